Implementation
==============

We implement two builds of the same RTL. The full build is synthesized and
timed unit by unit at the slow corner without wires. The reduced build (Nr 8,
Nt 4, K 8, four contexts) is synthesized by units and stitched into one
netlist for gate-level simulation. It is also laid out part by part at both
corners, and the routed parts are stitched again under the top for timing
between parts.

Synthesis and layout run through the OpenROAD flow on ASAP7 with one config
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``) for every run. The
full build is near three million cells, so ``make synth`` synthesizes each
unit of ``jmd_top`` on its own (Yosys with yosys-slang,
``SYNTH_ARGS = -noabc``) and times each netlist with OpenSTA at the slow
corner with an ideal clock and no wires. The RAM wrappers map every array
above 4,096 bits to the fakeram7 and fakeregfile macros listed in the config.
One level stage stands for all sixteen. Stage 15 works on row 0 with the
fifteen levels above it, so it has the widest interference sum and the
longest path. The glue of ``jmd_top`` is synthesized with every unit as a
black box.

Port budgets
------------

Each unit is timed with separate minimum and maximum input and output delays
that stand for the flip-flop or macro on the other side of the port, plus
100 ps of wire. The flip-flop's slow clock to output is the 101 ps that
synthesis gives its own flip-flops (DFFHQx4), not the 65 ps liberty figure of
DFFHQNx1 that earlier runs used. Because each unit assumes only a register on
the other side, ``syn/ports.py`` pairs every unit output with the inputs it
drives in ``jmd_top`` and checks that the logic on both sides still fits the
2.5 ns period. The timing script also lists every feedthrough (a path from an
input port to an output port of a unit), and ``syn/ports.py`` chains a
connection through it. The arrival at the driver's output, the delay of each
feedthrough on the way and the receiver's path to its register, with 100 ps
of wire for each hop between units, must fit the period. Each of these
delays is the period less the path's slack and the budgets of its ports. A
port's slack is that of its worst path, so where a feedthrough is the worst
path of a port, the delay taken for the register side of that port is an
upper bound. A chain can pass several units and is followed until it ends at
a register, and one that comes back to a feedthrough it has already passed
fails as a loop. Feedthroughs at the ports of ``jmd_top`` are listed but not
chained, because their other side is outside the block. Before placement
only data pins are timed, because the reset input has no buffer tree until
placement.

Unit synthesis
--------------

Every unit of the full build is synthesized alone and timed at the slow
corner at 400 MHz. The rows come from one ``make synth`` on 79b7664, which
took about an hour with two units at a time, and from ``make synth-jmd_sched``
on c41a274, the only unit whose RTL changed between the two commits. The
report step (``make synth-report``) over these logs pairs the connections
between units with ``syn/ports.py``.

+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| unit                                | cells               | area (um^2, macros included) | worst setup slack | feedthroughs | make target           |
+=====================================+=====================+==============================+===================+==============+=======================+
| ``jmd_csr``                         | 32,342              | 3,972.9                      | +1330.2 ps        | 4            | ``synth-jmd_csr``     |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_ctx``                         | 27,373              | 3,638.2                      | +1653.0 ps        | 0            | ``synth-jmd_ctx``     |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_jobq``                        | 48,486 (10 macros)  | 9,432.3                      | +1315.2 ps        | 1            | ``synth-jmd_jobq``    |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_sqrd``                        | 337,489             | 43,825.2                     | +467.2 ps         | 2            | ``synth-jmd_sqrd``    |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_chst``                        | 125,767 (23 macros) | 53,784.8                     | +1082.5 ps        | 6            | ``synth-jmd_chst``    |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_sched``                       | 62,152              | 7,539.7                      | +807.8 ps         | 1            | ``synth-jmd_sched``   |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_ingress``                     | 39,374 (17 macros)  | 52,284.9                     | +844.0 ps         | 0            | ``synth-jmd_ingress`` |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_apri``                        | 91,806 (14 macros)  | 35,528.6                     | +1115.1 ps        | 0            | ``synth-jmd_apri``    |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_rot``                         | 265,906             | 34,000.1                     | +716.8 ps         | 3            | ``synth-jmd_rot``     |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_level``, stage 15 (one of 16) | 178,851             | 21,894.7                     | +632.5 ps         | 4            | ``synth-jmd_level``   |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_soft``                        | 129,667             | 15,123.4                     | +603.9 ps         | 0            | ``synth-jmd_soft``    |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_egress``                      | 83,935 (4 macros)   | 21,090.6                     | +1240.3 ps        | 0            | ``synth-jmd_egress``  |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+
| ``jmd_top`` glue                    | 2                   | 0.5                          | +2246.8 ps        | 0            | ``synth-glue``        |
+-------------------------------------+---------------------+------------------------------+-------------------+--------------+-----------------------+

No unit has negative setup slack. Counting stage 15 sixteen times, the full
build is at most 4,105,915 cells. ``syn/ports.py`` pairs 167 connections
between units, 32 of them chained through a feedthrough, and none fails.
The worst is ``jmd_chst`` ``o_soft_rd_data`` into ``jmd_soft`` at
+722.5 ps.

Parts
-----

The reduced build is laid out part by part, because the whole reduced top is
far past what routes in 24 GB. A part holds at most about 35,000 cells.
``jmd_chst``, ``jmd_egress``, ``jmd_rot``, ``jmd_level``, ``jmd_sqrd`` and
``jmd_sqrd_dp`` only connect their parts, so every cell of the reduced build
sits in a part, and the other units are laid out whole. Of the level stage
parts, ``jmd_lvl_cancel`` and ``jmd_bmrg`` take STAGE and their ports change
with it, so each stage has its own layout (``jmd_lvl_cancel_stage0`` to
``jmd_lvl_cancel_stage6`` and ``jmd_bmrg_stage0`` to ``jmd_bmrg_stage6``,
with stage 7 in ``jmd_lvl_cancel`` and ``jmd_bmrg``). ``jmd_lvl_enumerate``
and ``jmd_lvl_metric`` take no parameter, so their stage 7 layouts serve
every stage. The table below gives stage 7, the largest, whose
interference sum covers the seven levels above it. ``jmd_chst_row_lower``
and ``jmd_chst_row_upper`` are the two ``jmd_chst_row_store`` instances, for
level stages 0 to 3 and 4 to 7. The counts below are from
``make synth-reduced-<part>`` on the release RTL of each part, and for
``jmd_sched`` on this tree. The a priori input adds ``jmd_apri`` and changes
``jmd_soft``, ``jmd_jobq``, ``jmd_csr``, ``jmd_ctx`` and the parts that carry
the vector tag, whose rows here were not synthesized again. The layouts of
this tree below give their placed cell counts.

+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| part                    | unit               | instances | cells             | worst setup slack | make target                           |
+=========================+====================+===========+===================+===================+=======================================+
| ``jmd_csr``             | jmd_csr            | 1         | 8,051             | +1558.2 ps        | ``synth-reduced-jmd_csr``             |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_ctx``             | jmd_ctx            | 1         | 4,841             | +1806.7 ps        | ``synth-reduced-jmd_ctx``             |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_jobq``            | jmd_jobq           | 1         | 13,796 (2 macros) | +1626.7 ps        | ``synth-reduced-jmd_jobq``            |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sched``           | jmd_sched          | 1         | 17,938            | +1296.5 ps        | ``synth-reduced-jmd_sched``           |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_soft``            | jmd_soft           | 1         | 15,142            | +809.2 ps         | ``synth-reduced-jmd_soft``            |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_ingress``         | jmd_ingress        | 1         | 25,169 (2 macros) | +1382.5 ps        | ``synth-reduced-jmd_ingress``         |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_chst_control``    | jmd_chst           | 1         | 2,391             | +1719.7 ps        | ``synth-reduced-jmd_chst_control``    |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_chst_qh_store``   | jmd_chst           | 1         | 3,331 (2 macros)  | +2052.1 ps        | ``synth-reduced-jmd_chst_qh_store``   |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_chst_row_lower``  | jmd_chst           | 1         | 14,257            | +1958.2 ps        | ``synth-reduced-jmd_chst_row_lower``  |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_chst_row_upper``  | jmd_chst           | 1         | 26,153            | +1949.8 ps        | ``synth-reduced-jmd_chst_row_upper``  |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_chst_soft_store`` | jmd_chst           | 1         | 2,282             | +1982.9 ps        | ``synth-reduced-jmd_chst_soft_store`` |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_egress_rsv``      | jmd_egress         | 1         | 3,297             | +1469.7 ps        | ``synth-reduced-jmd_egress_rsv``      |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_egress_chain``    | jmd_egress         | 1         | 7,784             | +1860.7 ps        | ``synth-reduced-jmd_egress_chain``    |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_egress_store``    | jmd_egress         | 1         | 19,994 (4 macros) | +1609.3 ps        | ``synth-reduced-jmd_egress_store``    |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_egress_pack``     | jmd_egress         | 1         | 10,037            | +1710.2 ps        | ``synth-reduced-jmd_egress_pack``     |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_egress_out``      | jmd_egress         | 1         | 4,530             | +1747.3 ps        | ``synth-reduced-jmd_egress_out``      |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_page_pool``       | jmd_egress         | 1         | 1,873             | +1757.7 ps        | ``synth-reduced-jmd_page_pool``       |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_rot_operand``     | jmd_rot            | 1         | 4,121             | +2029.3 ps        | ``synth-reduced-jmd_rot_operand``     |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_cmul``            | jmd_rot            | 8         | 7,981             | +974.9 ps         | ``synth-reduced-jmd_cmul``            |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_rot_sum``         | jmd_rot            | 1         | 7,447             | +1654.2 ps        | ``synth-reduced-jmd_rot_sum``         |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_lvl_cancel``      | jmd_level, stage 7 | 1         | 8,951             | +1237.6 ps        | ``synth-reduced-jmd_lvl_cancel``      |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_lvl_enumerate``   | jmd_level, stage 7 | 1         | 9,937             | +803.2 ps         | ``synth-reduced-jmd_lvl_enumerate``   |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_lvl_metric``      | jmd_level, stage 7 | 1         | 30,102            | +1063.0 ps        | ``synth-reduced-jmd_lvl_metric``      |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_bmrg``            | jmd_level, stage 7 | 1         | 26,323            | +951.0 ps         | ``synth-reduced-jmd_bmrg``            |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_load``       | jmd_sqrd           | 1         | 2,321             | +1903.3 ps        | ``synth-reduced-jmd_sqrd_load``       |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_job``        | jmd_sqrd           | 1         | 2,227             | +1878.7 ps        | ``synth-reduced-jmd_sqrd_job``        |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_tag``        | jmd_sqrd           | 1         | 121               | +2213.4 ps        | ``synth-reduced-jmd_sqrd_tag``        |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_matrix``     | jmd_sqrd           | 1         | 10,025            | +1953.8 ps        | ``synth-reduced-jmd_sqrd_matrix``     |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_operand``    | jmd_sqrd           | 1         | 6,961             | +1675.2 ps        | ``synth-reduced-jmd_sqrd_operand``    |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_accum``      | jmd_sqrd           | 1         | 3,340             | +1612.9 ps        | ``synth-reduced-jmd_sqrd_accum``      |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_result``     | jmd_sqrd           | 1         | 8,757             | +2015.3 ps        | ``synth-reduced-jmd_sqrd_result``     |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_rsqrt``           | jmd_sqrd           | 1         | 3,674             | +1160.0 ps        | ``synth-reduced-jmd_rsqrt``           |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_scalar``     | jmd_sqrd           | 1         | 4,668             | +1310.7 ps        | ``synth-reduced-jmd_sqrd_scalar``     |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_ctrl``       | jmd_sqrd           | 1         | 1,342             | +1636.9 ps        | ``synth-reduced-jmd_sqrd_ctrl``       |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_wb``         | jmd_sqrd           | 1         | 4,837             | +1624.6 ps        | ``synth-reduced-jmd_sqrd_wb``         |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_lane``       | jmd_sqrd           | 4         | 11,507            | +1009.3 ps        | ``synth-reduced-jmd_sqrd_lane``       |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+
| ``jmd_sqrd_tree``       | jmd_sqrd           | 3         | 1,035             | +1756.3 ps        | ``synth-reduced-jmd_sqrd_tree``       |
+-------------------------+--------------------+-----------+-------------------+-------------------+---------------------------------------+

A part synthesized alone keeps logic that the whole unit would share or
remove across its ports, so the parts add up to slightly more than their
unit. The parts of ``jmd_chst`` come to 46,748 cells against 45,015 for
``synth-reduced-jmd_chst``, those of ``jmd_egress`` to 47,515 against
46,034, those of ``jmd_rot`` to 75,416 against 72,469, those of stage 7 of
``jmd_level`` to 76,059 against 67,446 for the stage, and those of
``jmd_sqrd`` to 97,406 against 90,158. All parts together, with the level
stage counted once, come to 422,240 cells. Level stages 0 to 6 add 411,193
(42,560, 56,220, 59,053, 59,592, 63,002, 64,904 and 65,862 cells), which
gives 833,433 cells against the 811,413 of the whole reduced build in
``make synth-reduced``. Nothing of the reduced build is outside a part. The
glue of ``jmd_top`` is one flip-flop and one gate. These sums were taken
before this tree's changes to ``jmd_chst_qh_store`` (1,665 cells before,
3,331 now, of which the write register holds 517 flip-flops),
``jmd_lvl_enumerate`` (10,397 before), ``jmd_lvl_metric`` (30,388),
``jmd_jobq`` (13,568) and ``jmd_ingress`` (24,921). The part rows above
give the new counts. The stitched netlist of this tree has 807,559 cells
(see Stitched netlist and gate-level checks).

The reduced-build runs of the units list their feedthroughs too. ``jmd_csr``
has four (``i_evt_drain_done`` and ``i_evt_reset_done`` to
``o_cfg_pending_valid`` and ``o_ring_prod``), ``jmd_chst`` six (the reads
and the write port to ``o_wr_ready``), each level stage four, ``jmd_rot``
three, ``jmd_sqrd`` two (``i_ctx_epoch`` to ``o_done`` and ``o_wr_valid``),
``jmd_jobq`` one (``i_quiesce`` to ``o_quiesced``) and ``jmd_sched`` one
(``i_ctx_state`` to ``o_rd_valid``). The other units and the glue have none.
Inside the units that only connect parts, feedthroughs of parts join their
neighbours within the unit. ``synth-reduced-<part>`` lists them as follows.

* 45 in ``jmd_egress_store`` (the output pick from the ready counts and
  credits), 2 each in ``jmd_egress_chain`` and ``jmd_egress_rsv`` and 1 in
  ``jmd_egress_out``
* 4 in ``jmd_lvl_cancel``
* 3 in ``jmd_rot_operand``
* 3 in ``jmd_sqrd_ctrl`` and 15 in ``jmd_sqrd_wb``, which has no clock

The remaining ``jmd_sqrd`` parts were synthesized before the listing. Paths
that cross from part to part are timed on the routed parts by
``make sta-reduced`` (see Timing between parts).

Stitched netlist and gate-level checks
--------------------------------------

``make synth-reduced`` synthesizes the reduced build by units with the same
config and SDC: every unit, each of the eight level stages (``jmd_level``
with STAGE 0 to 7, whose rows differ) and the glue of ``jmd_top`` with the
units as black boxes. ``syn/gate/stitch.py`` renames the stages (for example
``jmd_level_stage3``) and checks that every black box gets exactly one
netlist whose ports match the glue bit for bit, that no module is defined
twice and that every cell and macro has a model. On this tree it writes one
netlist of 807,577 instances (807,559 cells and macros in 18 unit
instances) whose top has the RTL's ports. Its unit netlists come from a
``make synth-reduced`` on f0d36f8 and from ``synth-reduced-jmd_chst``,
``synth-reduced-jmd_jobq`` and ``synth-reduced-jmd_ingress`` on 3e7ca65, the
three units whose RTL changed between the two commits. Two checks run on
it.

* ``make gate-reset-top`` starts it from X in Icarus with the platform's cell
  models. The thirteen outputs that the interface holds low in reset must be
  low from the first edge and known throughout, and ``o_scr_clear``, which
  is not reset and is defined only with ``o_scr_valid``, must be known
  whenever ``o_scr_valid`` is high.
* ``make gate-smoke`` runs the smoke test of the C++ harness on the same
  netlist. Verilator cannot take the netlist with the cell models in 24 GB,
  so each part is first turned into logic from the Liberty functions and
  mapped exactly onto 6-input lookup tables by Yosys and ABC. That model is
  two-state, so X is checked only by the Icarus run.

On this tree's netlist ``make gate-reset-top`` passes. The thirteen outputs
are low in reset and known over all 2,219 cycles from X, and the one credit
message has ``o_scr_clear`` known. ``make gate-smoke`` passes too, in 702
cycles, the same count as the RTL run of the smoke test on the reduced
build. ``make gate-reset`` checks the reduced netlists of the four units
that drive the top's control outputs (``jmd_csr``, ``jmd_jobq``,
``jmd_ingress``, ``jmd_egress``) alone in the same way, in seconds, and
passes for all four on the same netlists. On 740bb2c ``make gate-reset-top``
took 13 min 25 s and 8.3 GB in Icarus, and ``make gate-smoke`` 24 min and
3.3 GB with the lookup-table mapping. Their times on this tree were not
recorded.

Layout
------

``make pnr`` takes the reduced build through placement and routing part by
part. A layout passes when every net is routed, the router reports no DRC
violation and no setup or hold slack is negative at either corner
(``CORNERS = WC BC``). A part without a clock port (``jmd_sqrd_wb``) is timed
against a virtual clock with the same port budgets. The SDC has no timing
exceptions.

A layout times every path inside its part with real wires, but it assumes a
register beyond each port of the part. A path that runs from one part into
another is therefore timed only in pieces by these runs (see Timing between
parts).

The layouts with the 101 ps budget follow, each from the commit named. The
cell counts here are those of the placed design. They are the layouts of the
release RTL, 915ab42, before the a priori input. The a priori input adds
``jmd_apri`` and changes ``jmd_soft``, ``jmd_sched``, ``jmd_jobq``,
``jmd_csr`` and ``jmd_ctx``, and the vector tag and block mode in
``jmd_pkg.sv`` that ``jmd_ingress``, ``jmd_bmrg``, ``jmd_lvl_cancel``,
``jmd_chst_control``, ``jmd_rot_operand`` and ``jmd_sqrd_job`` read, so these
parts have no layout of this tree yet. The other parts read none of the
changed RTL apart from new types and parameters of ``jmd_pkg.sv`` that they
do not use.

+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| part                           | cells  | utilization | WC setup / hold    | BC setup / hold    | DRC | unrouted | commit  | make target                 |
+================================+========+=============+====================+====================+=====+==========+=========+=============================+
| ``jmd_sched``                  | 12,593 | 41.0%       | +1010.0 / +41.5 ps | +1707.7 / +33.5 ps | 0   | 0        | babef1f | ``pnr-jmd_sched``           |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_soft``                   | 14,636 | 40.0%       | +480.5 / +53.9 ps  | +1393.6 / +10.1 ps | 0   | 0        | 56d84c6 | ``pnr-jmd_soft``            |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_chst_row_lower``         | 13,745 | 40.6%       | +1289.6 / +57.6 ps | +1756.8 / +42.7 ps | 0   | 0        | 2c0b2bd | ``pnr-jmd_chst_row_lower``  |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_page_pool``              | 1,829  | 40.7%       | +1444.5 / +79.7 ps | +1914.6 / +46.1 ps | 0   | 0        | 8a006a9 | ``pnr-jmd_page_pool``       |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_rot_sum``                | 7,966  | 42.6%       | +1535.4 / +47.8 ps | +1933.8 / +32.9 ps | 0   | 0        | babef1f | ``pnr-jmd_rot_sum``         |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_lvl_enumerate``, stage 7 | 9,961  | 40.9%       | +519.9 / +21.0 ps  | +1485.3 / +25.4 ps | 0   | 0        | f0d36f8 | ``pnr-jmd_lvl_enumerate``   |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_lvl_metric``, stage 7    | 29,286 | 39.9%       | +531.2 / +16.6 ps  | +1470.0 / +21.8 ps | 0   | 0        | 53fa36c | ``pnr-jmd_lvl_metric``      |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_bmrg``, stage 7          | 25,924 | 40.9%       | +339.5 / +62.5 ps  | +1420.6 / +37.1 ps | 0   | 0        | 9228480 | ``pnr-jmd_bmrg``            |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_accum``             | 3,299  | 40.6%       | +1328.6 / +49.8 ps | +1851.1 / +41.6 ps | 0   | 0        | 8a006a9 | ``pnr-jmd_sqrd_accum``      |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_rsqrt``                  | 3,530  | 39.6%       | +832.3 / +59.8 ps  | +1714.5 / +41.2 ps | 0   | 0        | 8a006a9 | ``pnr-jmd_rsqrt``           |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_ctrl``              | 1,434  | 42.8%       | +1433.1 / +16.0 ps | +1910.9 / +16.0 ps | 0   | 0        | 8a006a9 | ``pnr-jmd_sqrd_ctrl``       |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_tree``              | 1,272  | 46.5%       | +1681.5 / +54.5 ps | +2007.9 / +42.2 ps | 0   | 0        | 8a006a9 | ``pnr-jmd_sqrd_tree``       |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_egress_chain``           | 7,202  | 39.0%       | +1558.2 / +65.1 ps | +1977.9 / +44.3 ps | 0   | 0        | f5f3bd7 | ``pnr-jmd_egress_chain``    |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_cmul``                   | 7,870  | 40.1%       | +726.2 / +38.4 ps  | +1549.2 / +29.1 ps | 0   | 0        | f5f3bd7 | ``pnr-jmd_cmul``            |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_lane``              | 11,499 | 40.6%       | +935.1 / +19.3 ps  | +1707.2 / +23.8 ps | 0   | 0        | f5f3bd7 | ``pnr-jmd_sqrd_lane``       |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_egress_out``             | 4,732  | 42.1%       | +1437.7 / +66.7 ps | +1979.3 / +45.3 ps | 0   | 0        | f5f3bd7 | ``pnr-jmd_egress_out``      |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_chst_row_upper``         | 25,275 | 40.9%       | +1247.0 / +56.0 ps | +1762.6 / +38.1 ps | 0   | 0        | f5f3bd7 | ``pnr-jmd_chst_row_upper``  |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_ctx``                    | 5,236  | 42.9%       | +1514.5 / +36.9 ps | +1988.9 / +32.7 ps | 0   | 0        | e6300f9 | ``pnr-jmd_ctx``             |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_csr``                    | 9,123  | 44.5%       | +1067.0 / +53.2 ps | +1830.4 / +41.2 ps | 0   | 0        | e6300f9 | ``pnr-jmd_csr``             |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_chst_control``           | 2,844  | 45.2%       | +1530.1 / +67.0 ps | +1885.2 / +43.2 ps | 0   | 0        | 15fd605 | ``pnr-jmd_chst_control``    |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_egress_pack``            | 9,508  | 40.4%       | +1001.5 / +66.4 ps | +1802.0 / +44.1 ps | 0   | 0        | 15fd605 | ``pnr-jmd_egress_pack``     |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_ingress``                | 24,850 | 40.6%       | +588.5 / +17.3 ps  | +1470.0 / +13.2 ps | 0   | 0        | 1681566 | ``pnr-jmd_ingress``         |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_load``              | 2,742  | 45.3%       | +1710.6 / +72.7 ps | +1997.3 / +38.4 ps | 0   | 0        | 15fd605 | ``pnr-jmd_sqrd_load``       |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_matrix``            | 10,795 | 26.9%       | +1384.2 / +79.5 ps | +1844.9 / +39.5 ps | 0   | 0        | 15fd605 | ``pnr-jmd_sqrd_matrix``     |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_operand``           | 10,357 | 5.6%        | +792.8 / +115.1 ps | +1515.7 / +64.5 ps | 0   | 0        | 15fd605 | ``pnr-jmd_sqrd_operand``    |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_tag``               | 166    | 45.1%       | +2165.7 / +12.3 ps | +2256.0 / +23.2 ps | 0   | 0        | 740bb2c | ``pnr-jmd_sqrd_tag``        |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_lvl_cancel``, stage 7    | 9,041  | 41.5%       | +984.8 / +17.2 ps  | +1716.7 / +1.5 ps  | 0   | 0        | 740bb2c | ``pnr-jmd_lvl_cancel``      |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_egress_rsv``             | 3,313  | 41.0%       | +1288.8 / +74.8 ps | +1844.5 / +44.0 ps | 0   | 0        | 740bb2c | ``pnr-jmd_egress_rsv``      |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_chst_soft_store``        | 2,235  | 40.9%       | +1542.3 / +57.7 ps | +1958.1 / +42.6 ps | 0   | 0        | 740bb2c | ``pnr-jmd_chst_soft_store`` |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_scalar``            | 4,842  | 41.6%       | +1179.8 / +42.8 ps | +1895.6 / +33.9 ps | 0   | 0        | 740bb2c | ``pnr-jmd_sqrd_scalar``     |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_rot_operand``            | 5,111  | 45.3%       | +1613.2 / +42.9 ps | +1949.2 / +14.9 ps | 0   | 0        | 740bb2c | ``pnr-jmd_rot_operand``     |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_job``               | 3,203  | 24.8%       | +1358.5 / +57.1 ps | +1832.0 / +42.3 ps | 0   | 0        | 740bb2c | ``pnr-jmd_sqrd_job``        |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_wb``                | 6,855  | 13.2%       | +977.5 / +91.5 ps  | +1556.9 / +54.3 ps | 0   | 0        | 740bb2c | ``pnr-jmd_sqrd_wb``         |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_sqrd_result``            | 11,166 | 17.7%       | +1268.6 / +79.4 ps | +1765.1 / +35.0 ps | 0   | 0        | 740bb2c | ``pnr-jmd_sqrd_result``     |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_jobq``                   | 14,768 | 42.3%       | +1354.1 / +40.1 ps | +1833.2 / +15.4 ps | 0   | 0        | 950f159 | ``pnr-jmd_jobq``            |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_chst_qh_store``          | 4,879  | 41.3%       | +1000.1 / +30.2 ps | +1098.5 / +24.2 ps | 0   | 0        | 915ab42 | ``pnr-jmd_chst_qh_store``   |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+
| ``jmd_egress_store``           | 20,134 | 30.3%       | +970.2 / +42.1 ps  | +1642.3 / +15.7 ps | 0   | 0        | 915ab42 | ``pnr-jmd_egress_store``    |
+--------------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-----------------------------+

Every run passes. The flow runs with its stock runtime settings. The
parts from 740bb2c were laid out on that commit, whose RTL and flow files
are those of 915ab42 for those parts. The rows of ``jmd_chst_qh_store`` and
``jmd_egress_store`` come from 915ab42, which changed them, and those of
``jmd_lvl_enumerate``, ``jmd_lvl_metric``, ``jmd_jobq`` and ``jmd_ingress``
from the commits that last changed them. Laid out again on 915ab42,
``jmd_lvl_enumerate``, ``jmd_lvl_metric``, ``jmd_chst_row_lower``,
``jmd_chst_row_upper``, ``jmd_sqrd_lane`` and ``jmd_sqrd_result`` give
exactly the cell counts and slacks of their rows. In
``syn/config.mk`` it shows the settings of other parts, and the hold margin
of ``jmd_jobq``, which this file now sets to 0 for every other part, the
flow's default. ``jmd_lvl_metric`` started on 53fa36c, and the work tree
moved to f0d36f8 during its synthesis, so its later stages read the
``syn/config.mk`` of f0d36f8, which differs only in those settings. The
other rows come from earlier commits whose flow inputs for that part are
the same. ``git diff`` from each of them to 915ab42 touches none of the
RTL files the part reads, ``syn/flow.sh`` in its layout mode or
``syn/layout_check.tcl``. For ``jmd_bmrg`` it also shows ``jmd_pkg.sv``,
and in ``syn/config.mk`` and ``syn/constraint.sdc`` the die sizes of other
parts and a comment. Its netlist from ``synth-reduced-jmd_bmrg`` was
compared with the run's own and is the same file. ``jmd_egress_pack`` and
``jmd_sqrd_matrix`` were stopped in detailed routing to free memory and
resumed from the same run's global route, and so was ``jmd_sqrd_result``,
which was stopped by mistake. The level stage parts in this table are
those of stage 7. ``jmd_lvl_cancel`` and ``jmd_bmrg`` of stages 0 to 6 have
no row yet.

``jmd_chst_qh_store`` passes with its write data copied on the falling
edge. Its ``fakeram7_64x256`` macros ask 50 ps of hold, and their clock
pins sit about 22 ps behind the flip-flops in the clock tree, so a
flip-flop on the rising edge that drives a macro data pin directly misses
hold at BC (13.4 ps short with a write register on the rising edge, 14.4 ps
with the data straight from the ports). Hold repair for hundreds of such
bits reached the resizer's buffer limit with a 20 ps margin. The copy on the
falling edge launches half a period away from the macro's edge, so these
paths now hold by more than a nanosecond and the part's worst hold path is
an input port at +24.2 ps. The setup side of the copy is half a period,
which leaves +1000.1 ps at WC.

``jmd_jobq`` passes with a hold repair margin of 20 ps, set for this part
alone in ``syn/config.mk``. With the stock margin it missed hold by 5.8 ps
at BC on the read address of its channel buffer (``hbuf_raddr_r`` into the
``fakeregfile_64x64`` macro), whose read clock arrives 18 ps after the
register's.

``jmd_egress_store`` passes at 30% utilization with its four
``fakeram7_256x256`` macros in one row along the bottom of the core
(``syn/macros_egress_store.tcl``). Each macro has its 525 signal pins on its
left edge (84 um), so each stands unmirrored with a channel of about 30 um in
front of that edge, and the pick logic sits above the row. Global routing
then ends without overflow, and detailed routing goes from 7,226 violations
after its first pass to none, in 1 h 19 min and 10.6 GB at two threads. The
earlier floorplans failed. At 40% detailed routing was left with 7,525
violations after its first pass and was stopped. At 25% the macro placer
left channels between the macros that the power grid could not repair
(PDN-0179). With the macros in two columns at the core's left and right
edges, the left column unmirrored and the right one mirrored, every pin edge
faced the core boundary rather than the cells, and global routing ended with
an overflow of 361 (GRT-0116).

The machine has 24 GB and 8 cores, and the parts ran two to six at a time
beside synthesis and simulation. The synthesized parts are summed after the
parts table above.

Layouts of this tree, with the a priori input, have started with the level
stage parts, whose ports the wider vector tag changed. The level stage
parts of stages 2 to 7 come from 153827f, ``jmd_sched`` from c41a274 and
the others from 54dbd9e, whose RTL of these parts is this tree's, and every
one passes.
``jmd_apri`` took 1 h 45 min and peaked at 13.9 GB in detailed routing. Its
worst hold path at BC (+1.5 ps) runs from the cycle counter of its delay
line into the read address of a ``fakeregfile_128x64``. ``jmd_bmrg`` of
stages 0 to 6 and ``jmd_soft`` have no layout of this tree yet.

+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| part                        | cells  | utilization | WC setup / hold    | BC setup / hold    | DRC | unrouted | commit  | make target                   |
+=============================+========+=============+====================+====================+=====+==========+=========+===============================+
| ``jmd_lvl_cancel``, stage 7 | 9,046  | 41.5%       | +981.8 / +15.4 ps  | +1715.5 / +1.8 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel``        |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_bmrg``, stage 7       | 25,789 | 40.9%       | +340.4 / +42.6 ps  | +1423.6 / +34.6 ps | 0   | 0        | 153827f | ``pnr-jmd_bmrg``              |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 6 | 8,077  | 41.8%       | +924.5 / +4.6 ps   | +1719.1 / +1.8 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel_stage6`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 5 | 7,050  | 42.0%       | +1002.8 / +8.3 ps  | +1726.4 / +1.8 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel_stage5`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 4 | 6,130  | 42.3%       | +1101.3 / +8.2 ps  | +1719.1 / +1.8 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel_stage4`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 3 | 4,672  | 43.1%       | +1179.6 / +12.3 ps | +1739.7 / +1.8 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel_stage3`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 2 | 4,201  | 43.2%       | +1255.7 / +13.4 ps | +1773.4 / +1.9 ps  | 0   | 0        | 153827f | ``pnr-jmd_lvl_cancel_stage2`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 1 | 3,471  | 43.9%       | +1409.1 / +6.2 ps  | +1842.6 / +1.9 ps  | 0   | 0        | 54dbd9e | ``pnr-jmd_lvl_cancel_stage1`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_lvl_cancel``, stage 0 | 1,549  | 50.5%       | +1751.6 / +13.4 ps | +2047.0 / +1.8 ps  | 0   | 0        | 54dbd9e | ``pnr-jmd_lvl_cancel_stage0`` |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_sched``               | 17,917 | 40.9%       | +952.5 / +50.1 ps  | +1692.2 / +38.9 ps | 0   | 0        | c41a274 | ``pnr-jmd_sched``             |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_ingress``             | 24,888 | 40.6%       | +628.2 / +13.6 ps  | +1493.8 / +15.1 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_ingress``           |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_apri``                | 31,887 | 41.0%       | +1048.9 / +40.9 ps | +1764.4 / +1.5 ps  | 0   | 0        | 54dbd9e | ``pnr-jmd_apri``              |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_jobq``                | 14,676 | 42.5%       | +1238.0 / +37.9 ps | +1824.3 / +17.0 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_jobq``              |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_csr``                 | 10,308 | 44.7%       | +1186.6 / +46.8 ps | +1882.7 / +36.3 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_csr``               |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_ctx``                 | 7,505  | 42.4%       | +1490.4 / +39.9 ps | +1987.1 / +32.6 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_ctx``               |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_chst_control``        | 2,881  | 45.4%       | +1551.7 / +88.8 ps | +1889.6 / +42.4 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_chst_control``      |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_rot_operand``         | 5,131  | 45.4%       | +1646.4 / +36.5 ps | +2036.4 / +14.7 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_rot_operand``       |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+
| ``jmd_sqrd_job``            | 3,199  | 24.6%       | +1334.8 / +55.8 ps | +1825.4 / +42.0 ps | 0   | 0        | 54dbd9e | ``pnr-jmd_sqrd_job``          |
+-----------------------------+--------+-------------+--------------------+--------------------+-----+----------+---------+-------------------------------+

Earlier layouts (14 parts, all passing, worst WC setup +386.6 ps) used the
65 ps budget and the units before their split, so they are not counted here.

Timing between parts
--------------------

``make sta-reduced`` times the reduced build as a block built from hard
parts. The stitched netlist keeps the hierarchy of the RTL down to the
parts. The glue of ``jmd_top`` and the units that only connect parts
(``jmd_chst``, ``jmd_egress``, ``jmd_rot``, ``jmd_sqrd``, ``jmd_sqrd_dp``,
and ``jmd_level`` and ``jmd_lvl`` at each of the eight stages) are
synthesized with every part and every other connecting unit as a black box
(``make synth-connect``, a few seconds each). ``syn/gate/stitch.py`` then
fills every black box, from the top down, with the connecting unit or with
the final netlist of the part's layout (``6_final.v``). It picks the one
netlist whose module and ``syn/syn.mk`` parameters match the instance, and
fails when none or more than one match, when a port differs in width, when
an input is left open, or when the instances that share a layout differ in
any parameter. With the full top every layout must be used. One layout
serves every instance of its part:

=========================== ========= =====================================
part                        instances where
=========================== ========= =====================================
``jmd_cmul``                8         ``jmd_rot``
``jmd_sqrd_lane``           4         ``jmd_sqrd_dp``
``jmd_sqrd_tree``           3         ``jmd_sqrd_dp``
``jmd_lvl_enumerate``       8         one in each level stage, stage 7 layout
``jmd_lvl_metric``          8         one in each level stage, stage 7 layout
=========================== ========= =====================================

``jmd_lvl_enumerate`` and ``jmd_lvl_metric`` take no parameter, so the
stage 7 layouts are the same design in every stage. Their neighbours differ,
so only the port loads and the clock arrival of stages 0 to 6 differ from
the layout's.

OpenSTA reads the netlist with the WC and BC libraries and the SDC of the
parts, and reads each layout's extracted parasitics (``6_final.spef``) onto
every instance of its part with ``read_spef -path <instance>``. Clocks are
propagated. Inside a part the clock runs through the part's own tree from
its clock port, and the clock ports of all parts are taken as balanced, that
is the clock is ideal at each of them. This is what the SDC already assumes
when it refers the port delays of a part to the part's own flip-flops. The
skew between two parts is therefore the difference of their own tree
delays.

A net between two parts exists only above them, so the parasitics of
neither layout reach from the driver to the load, and OpenSTA gives such a
wire edge no delay. The driver still sees the extracted stub from itself to
its part's port and the pin of the load, but not the stub inside the
receiving part (0.4 fF on the net we checked). Each such net is charged the
SDC's wire budget between units (``wire_delay``, which the script reads
from the SDC) and nothing else. The script sets it with
``set_assigned_delay -net -from <driver> -to <load>`` (OpenSTA's form of
``set_annotated_delay``) at max in both scenes, on every wire edge from a
driver in one part to a load in another part, in the glue of the top, or
back in the same part through its ports. At min the same edges get 0,
because the SDC's min input delays hold no wire and a wire that was never
built should not help hold. Edges from and to a port of the top keep the 0
that OpenSTA gives them, because the SDC's port delays hold their wire. On
the clock port this makes the clock ideal at every part's clock port.

Synthesis puts a buffer where a connecting unit drives two of its ports
from one net (seven in ``jmd_sqrd``, one in ``jmd_sqrd_dp``). Such a buffer
stands for wire, so the net into it is charged and the nets out of it are
not. The glue of ``jmd_top`` holds one flip-flop (``active_r``) and one AND
gate, which drive ``o_active``. They stay at the top without parasitics,
and the run lists them.

Setup is checked at WC and hold at BC on every path. The run reports the
worst slack of all paths and of the paths that cross a part boundary (those
through a charged load), each with its start and end point and its full
report, and the number of endpoints that fail setup and hold. It fails on
any negative slack, on a missing layout, netlist or SPEF, and on any
warning other than those from reading the libraries, for example a SPEF
line that names no net or pin of the netlist. ``SYN_LAYOUT_WORK`` names the
folder that holds the ``pnr-<part>`` folders when they belong to another
build, and ``SYN_STA_TOP`` names a connecting unit as a smaller top for a
trial, such as ``jmd_level_stage7``. Only the parts below it then need a
layout.

The earlier form of this check timed the synthesized netlist with a margin
for wires taken from the port paths of the layouts, and it failed setup.

Results
~~~~~~~

The full top has not been run yet. Only six layouts of this tree existed
for a trial (``jmd_chst_qh_store``, ``jmd_egress_store`` and the stage 7
layouts of ``jmd_lvl_cancel``, ``jmd_lvl_enumerate``, ``jmd_lvl_metric`` and
``jmd_bmrg``), so the check was run on level stage 7 alone with
``make sta-reduced SYN_STA_TOP=jmd_level_stage7`` on aa10673, whose RTL is
that of the layouts. The stitched stage has 74,212 cells in four parts, and
999 drivers with 1,000 loads carry the wire budget. The run passes.

=============================== ========= ===========================================================
check                           slack     path
=============================== ========= ===========================================================
setup, all paths, WC            +331.7 ps ``u_lvl/u_metric`` ``o_child_valid[11]`` into the first
                                          merge layer of ``u_bmrg``
setup, crossing, WC             +331.7 ps the same path
hold, all paths, BC             +1.2 ps   ``i_valid`` to ``o_row_rd``, a feedthrough of
                                          ``jmd_lvl_cancel`` between two ports of the stage
hold, crossing, BC              +33.8 ps  ``u_lvl/u_enumerate`` ``o_child_sym[41]`` into the same
                                          register of ``u_lvl/u_metric``
failing endpoints               0 / 0     setup / hold
=============================== ========= ===========================================================

On the worst crossing path the register of ``jmd_lvl_metric`` launches at a
clock arrival of 145.3 ps and the register of ``jmd_bmrg`` captures at
156.8 ps. The clock to output and the output buffer take 131.2 ps, and the
net between the parts takes the 100 ps of the budget. In the layout of
``jmd_bmrg`` alone the same path, from the input port against its budget,
is the worst at +339.5 ps. OpenSTA took 44 s and 923 MB, and the whole
target 2 min 9 s, most of it in ``make synth-connect``. The same target with
``SYN_STA_TOP=jmd_lvl_stage7`` (three parts, 48,288 cells) passes with
+473.5 ps from ``u_cancel`` into ``u_enumerate`` as its worst setup path.

Two things stand in the way of the full run besides the missing layouts.
The current tree's vector tag is 23 bits wide against the 22 of these
layouts, so ``syn/gate/stitch.py`` refuses them (``u_bmrg.i_head_tag``) until
the level stage parts are laid out again. ``jmd_apri`` is laid out with the
package's ``APR_SOFT_DELAY``, as ``jmd_top`` instantiates it.
