Juvisy-MUD coverage
===================

We measure code coverage of the RTL and the hits of the test plan's cover
points on the full build of ``jmd_top``, driven by the top-level C++ harness
tests. The build is the one that is synthesized and laid out. ``JMD_ASAP7``
is defined, so every RAM wrapper above 4,096 bits is tiled from the ASAP7
macros, which simulation takes from the models in ``rtl/asap7``. Every figure
in this document was measured by ``make coverage``.

How it is measured
------------------

The harness library of the full build (``dv/harness/tb.mk``) is verilated with
``--coverage-line`` and ``--coverage-user``, so every run of a full-build
top-level test writes its coverage data next to its log. Verilator's line
coverage also gives the branch points (``if``/``else`` arms and both sides of
``?:``), which is the branch coverage we report. Toggle coverage is not
collected. The reduced build carries no coverage.

The macro models are files of ``rtl/`` like the rest of the design, so their
lines and branches count. The full build instantiates four of them
(``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram7_64x256`` and
``fakeregfile_128x64``), and only these appear in the data. The reduced build
adds ``fakeregfile_64x64``, and the other six models are used by neither
build. Those seven models, and the flop arrays that the wrappers give above
4,096 bits without ``JMD_ASAP7``, are checked by the unit testbench of the
wrappers alone (``test-common-macro`` and ``test-common``) and are not in
these figures.

The module ``jmd_cover_points`` in ``dv/coverage/cover_points.sv`` is bound into
``jmd_top`` in that library. It holds the cover points and, in its ``final``
block, writes the coverage data through a DPI call
(``dv/coverage/coverage_write.cpp``), because the harness main does not write
it. The module only reads signals, so the design under test is the same one
that ``make test`` checks, and both targets use the same runs.

Every test in ``TOP_TESTS`` counts, including those that other fragments in
``dv/harness/`` add. Each runs once at seed 1 (``COV_SEED``). When
``make test`` and ``make coverage`` run in one make call at the default seed,
a test runs once and both targets read its result. A run passes under the
rule of ``test-top-<name>``. The data of passing runs is merged with
``verilator_coverage``, and the data of a failing run is left out. The script
``dv/coverage/coverage.py`` then keeps the points of ``rtl/``, writes the
annotated sources and computes the figures:

* A line is a source line of ``rtl/`` listed by a Verilator line point. It is
  covered when every line point that lists it was hit at least once.
* A branch is a Verilator branch point.
* The same statement in every instance and parameterization counts once, hit
  when any copy was hit. The report also gives the figures with each
  parameterization counted apart.

The target fails when lines or branches are below 90 % after the exclusions,
when a cover point or a bin of the issued-mode cross was never hit, or when a
test failed that is not in ``KNOWN_FAIL``. Each missed cover point and each
missed bin gets its own ``coverage: FAIL`` line. A test in ``KNOWN_FAIL`` that
fails is reported and left out of the merge without failing the target. A
missing file, a missing report section, an unreadable line in a coverage file,
a figure of ``verilator_coverage`` that disagrees with the script's own count
or an RTL source edited after the library was built also fail it.

Running it
----------

.. code-block:: sh

   make coverage

The outputs are placed under ``$(BUILD)/coverage``:

================= ============================================================
file              contents
================= ============================================================
``report.txt``    tests, figures, units, exclusions, cover points and every
                  uncovered line and branch
``annotate/``     the RTL sources annotated by ``verilator_coverage``
``merged.dat``    merged data of the passing tests
``rtl.dat``       the line and branch points of ``rtl/`` only
================= ============================================================

The runs themselves (log, exit status and coverage data of each test) are in
``$(BUILD)/tb_full/runs``, and the library with its ``build.log`` in
``$(BUILD)/tb_full/model``.

Results
-------

Measured by ``make coverage`` on this tree (in the ``.ci/run`` of 952d4e2),
with the macro models. Every test of ``TOP_TESTS`` passed and its data is
merged.

======================================== ===================== =====================
figure                                   lines                 branches
======================================== ===================== =====================
each statement once, after exclusions    99.01 % (2799/2827)   99.28 % (1244/1253)
each parameterization, after exclusions  98.63 % (2307/2339)   96.89 % (2958/3053)
each parameterization, no exclusions     76.76 % (2536/3304)   94.58 % (3227/3412)
======================================== ===================== =====================

The first row is the one held against the 90 % target. The last row is what
``verilator_coverage --report summary`` gives for ``rtl.dat``. Its low line
figure comes mostly from the macro-planning functions of ``jmd_ram_sp``, which
has many parameterizations and whose functions never run in simulation (see
Exclusions).

The macro branches add 11 lines and 24 branches to the first row, and every
one of them was hit: 5 lines and 16 branches of the four models, and 3 lines
and 4 branches in each of ``jmd_ram_sp`` and ``jmd_ram_1r1w``. With the
flop arrays in place of the macros the
same runs gave 99.00 % (2761/2789) of lines and 99.26 % (1208/1217) of
branches, and the same cover-point hits.

Per unit, after exclusions:

=============================== ==================== ====================
file                            lines                branches
=============================== ==================== ====================
``asap7/fakeram7_2048x39.sv``   100.00 % (1/1)       100.00 % (4/4)
``asap7/fakeram7_256x256.sv``   100.00 % (1/1)       100.00 % (4/4)
``asap7/fakeram7_64x256.sv``    100.00 % (1/1)       100.00 % (4/4)
``asap7/fakeregfile_128x64.sv`` 100.00 % (2/2)       100.00 % (4/4)
``common/jmd_cmul.sv``          100.00 % (3/3)       100.00 % (7/7)
``common/jmd_fifo.sv``          100.00 % (5/5)       100.00 % (8/8)
``common/jmd_ram_1r1w.sv``      100.00 % (4/4)       100.00 % (8/8)
``common/jmd_ram_sp.sv``        100.00 % (4/4)       100.00 % (8/8)
``common/jmd_rr_arb.sv``        100.00 % (6/6)       100.00 % (6/6)
``jmd_apri.sv``                 100.00 % (1/1)       100.00 % (2/2)
``jmd_apri_chain.sv``           100.00 % (48/48)     100.00 % (24/24)
``jmd_apri_credit.sv``          100.00 % (50/50)     92.86 % (13/14)
``jmd_apri_delay.sv``           100.00 % (4/4)       100.00 % (12/12)
``jmd_apri_read.sv``            100.00 % (36/36)     100.00 % (50/50)
``jmd_apri_rx.sv``              100.00 % (41/41)     96.15 % (25/26)
``jmd_apri_write.sv``           100.00 % (15/15)     100.00 % (14/14)
``jmd_axi_rd.sv``               100.00 % (30/30)     96.43 % (27/28)
``jmd_bitonic_merge.sv``        100.00 % (2/2)       100.00 % (2/2)
``jmd_bmrg.sv``                 100.00 % (55/55)     100.00 % (34/34)
``jmd_chst_bank.sv``            100.00 % (13/13)     100.00 % (18/18)
``jmd_chst_control.sv``         100.00 % (22/22)     100.00 % (2/2)
``jmd_chst_qh_store.sv``        100.00 % (8/8)       100.00 % (4/4)
``jmd_chst_row_store.sv``       100.00 % (10/10)     none
``jmd_csr.sv``                  100.00 % (117/117)   100.00 % (66/66)
``jmd_csr_axil.sv``             100.00 % (12/12)     100.00 % (20/20)
``jmd_ctx.sv``                  100.00 % (75/75)     96.67 % (29/30)
``jmd_egress_chain.sv``         100.00 % (38/38)     100.00 % (18/18)
``jmd_egress_out.sv``           100.00 % (56/56)     100.00 % (22/22)
``jmd_egress_pack.sv``          100.00 % (26/26)     100.00 % (36/36)
``jmd_egress_rsv.sv``           100.00 % (89/89)     100.00 % (52/52)
``jmd_egress_store.sv``         100.00 % (17/17)     100.00 % (16/16)
``jmd_ingress.sv``              100.00 % (116/116)   100.00 % (78/78)
``jmd_ingress_credit.sv``       100.00 % (53/53)     92.86 % (13/14)
``jmd_ingress_rx.sv``           100.00 % (17/17)     100.00 % (20/20)
``jmd_jobq.sv``                 100.00 % (22/22)     100.00 % (14/14)
``jmd_jobq_ctx.sv``             100.00 % (41/41)     100.00 % (62/62)
``jmd_lvl_cancel.sv``           100.00 % (50/50)     100.00 % (14/14)
``jmd_lvl_enumerate.sv``        100.00 % (82/82)     100.00 % (16/16)
``jmd_lvl_metric.sv``           100.00 % (32/32)     100.00 % (12/12)
``jmd_merge_cell.sv``           none                 100.00 % (4/4)
``jmd_page_pool.sv``            100.00 % (21/21)     100.00 % (18/18)
``jmd_rot_operand.sv``          100.00 % (24/24)     100.00 % (18/18)
``jmd_rot_sum.sv``              90.48 % (38/42)      100.00 % (2/2)
``jmd_rsqrt.sv``                100.00 % (12/12)     95.83 % (23/24)
``jmd_rsqrt_table.sv``          100.00 % (581/581)   none
``jmd_sched.sv``                98.29 % (172/175)    100.00 % (74/74)
``jmd_sched_apri.sv``           100.00 % (46/46)     100.00 % (24/24)
``jmd_sched_share.sv``          95.70 % (89/93)      100.00 % (36/36)
``jmd_soft.sv``                 100.00 % (81/81)     98.08 % (51/52)
``jmd_soft_prior.sv``           100.00 % (44/44)     100.00 % (14/14)
``jmd_soft_sort.sv``            100.00 % (37/37)     100.00 % (10/10)
``jmd_sqrd_accum.sv``           68.42 % (13/19)      100.00 % (14/14)
``jmd_sqrd_ctrl.sv``            100.00 % (156/156)   97.92 % (47/48)
``jmd_sqrd_job.sv``             89.29 % (25/28)      100.00 % (32/32)
``jmd_sqrd_lane.sv``            87.76 % (43/49)      100.00 % (2/2)
``jmd_sqrd_load.sv``            100.00 % (35/35)     100.00 % (24/24)
``jmd_sqrd_matrix.sv``          100.00 % (4/4)       100.00 % (12/12)
``jmd_sqrd_operand.sv``         100.00 % (38/38)     100.00 % (6/6)
``jmd_sqrd_result.sv``          100.00 % (8/8)       100.00 % (12/12)
``jmd_sqrd_scalar.sv``          94.29 % (33/35)      96.43 % (27/28)
``jmd_sqrd_tag.sv``             100.00 % (20/20)     100.00 % (2/2)
``jmd_sqrd_tree.sv``            100.00 % (5/5)       none
``jmd_sqrd_wb.sv``              100.00 % (41/41)     100.00 % (10/10)
``jmd_top.sv``                  100.00 % (1/1)       100.00 % (2/2)
=============================== ==================== ====================


Cover points
------------

Each cover point is a ``cover property`` of ``jmd_cover_points`` and counts
the cycles in which its condition holds. The table gives the totals over the
passing tests.

============================== ========================================== ====== ==========================
cover point                    counts a cycle in which                    hits   tests that hit it
============================== ========================================== ====== ==========================
``c_metric_saturated``         a valid survivor leaves a level stage      25874  65 tests
                               with metric ``METRIC_SAT``
``c_zero_column``              the QR takes a pivot whose norm is below   45     3 tests
                               ``QR_RANK_MIN`` (deficient column)
``c_bank_draining_to_loading`` a bank steps from DRAINING to LOADING      1728   60 tests
``c_axi_out_of_order``         a read burst starts before an older        3665   95 tests
                               burst has started
``c_axi_interleaved``          a beat arrives while another burst is      9258   85 tests
                               part way through
``c_axi_slverr``               a read beat carries SLVERR                 55     11 tests
``c_ctx_reset_in_flight``      a context enters RESETTING with issued     33     13 tests
                               vectors not yet out of ``jmd_soft``
``c_credit_withheld``          a beat of one context leaves while         19126  15 tests
                               another has no LLR credit and words ready
``c_partial_last_beat``        the last LLR beat of a block leaves with   3130   80 tests
                               ``TKEEP`` not all ones
============================== ========================================== ====== ==========================

The covergroup ``cg_issue`` samples every issued vector and crosses its
modulation, K and Nt (3 x 3 x 7 bins). All 63 combinations were issued, most
of the rare ones by ``corner_modes``.

Exclusions
----------

The exclusions live in ``dv/coverage/exclusions.txt``, one section per
exclusion with its reason. A section marked ``unreachable`` fails the target
if any of its points is ever hit, so a wrong reason cannot go unnoticed.

=================================== ======= ==============================================
exclusion                           points  reason
=================================== ======= ==============================================
assertion helpers                   166     code inside ```ifndef SYNTHESIS`` only feeds
                                            assertions (157 of the points were hit)
``jmd_ram_sp`` macro planning       31      constant functions called only in
                                            ``localparam`` expressions, so they run at
                                            elaboration
``jmd_ram_1r1w`` macro planning     17      as above
``jmd_bmrg`` list sizes             5       ``list_len`` and ``tree_layers``, called only
                                            in elaboration-time expressions
``jmd_cmul`` conjugate              1       ``CONJ_A`` is 0 in the only instance
=================================== ======= ==============================================

The two macro-planning exclusions hold in both RAM configurations, because the
functions are called only when the wrapper's parameters are elaborated. The
read steering of the ``g_macro`` branches and the macro models need no
exclusion, since every one of their lines and branches was hit.

Uncovered code
--------------

The report lists every uncovered line and branch. These are the groups, with
the stimulus we expect would reach them:

================================================ ==================================================
uncovered                                        stimulus
================================================ ==================================================
``jmd_sqrd_scalar`` saturated ``R_kk``           a column norm at the top of its range
``jmd_sqrd_scalar`` saturated sigma              a very large noise variance
``jmd_rot_sum`` saturated ``z``                  samples large against the channel
``jmd_soft`` scale shift 0                       a channel and ``LLR_SCALE`` that give a
                                                 soft-output shift of 0
``jmd_sched_share`` commit tier and bucket       enough committed traffic to take the buckets
limits                                           to their limits
``jmd_axi_rd`` flush with a read outstanding     a context reset while a descriptor or channel
                                                 read is in flight
``jmd_ingress_credit`` flush arm                 resets and drains while samples are arriving
``jmd_ingress`` empty block behind groups        a block whose every vector is dropped while
                                                 earlier groups of its context wait
``jmd_rsqrt`` Newton-step carry,                 not analysed
``jmd_sqrd_ctrl`` OP_Q without last
arms that end in ``return`` in ``jmd_sched``,    none, Verilator does not count them (see Known
``jmd_sqrd_accum``, ``jmd_sqrd_lane`` and        limitations)
``jmd_soft``
================================================ ==================================================

Soak test
---------

The other top-level tests each exercise one feature, so ``soak``
(``dv/tb/tb_tests_soak.cpp``) runs every context of the build at once and
mixes them all. Each context is enabled with a random mode, LLR scale, clamp,
ring size, read limit and sample ceiling, an egress reserve of 2 to 4 pages,
and a weight, committed share and ceiling within the rules of
``interface.rst``. It is kept fed with blocks of 1 to 320 vectors, most of them
not multiples of 16 and about one in eight a single vector. At random moments
the test commits valid configurations (some as a second commit behind a posted
descriptor, which may be rejected as busy) and invalid ones, drains contexts
and resets them with groups in flight, answers a descriptor or channel read
of one context with SLVERR or DECERR, changes shares, memory latency,
reordering, interleaving and TREADY backpressure, lets one or two sinks
withhold or trickle their LLR credits for a while, injects sample protocol
violations and sends vectors to contexts that are stopped. Drains, resets and
fault recoveries run beside the rest of the mix. The mix leaves out the global
reset, length and descriptor-format faults, ``AXI_LIMIT`` and ``QUIESCE``
changes under traffic, and drops of a running context for lack of credit.

Every check comes from ``interface.rst`` and the bit-exact model:

* Every LLR beat is compared with the model under its TID, with ``TKEEP`` and
  ``TLAST``. A block may be lost only to a reset or a fault of its context, or
  to a drain before its QR started, which the test confirms by ``STAT_QR`` and
  ``STAT_BLK`` both equalling the blocks delivered. No beat of a context may
  leave between its abort and its next ``ENABLE``.
* Sample credit never exceeds the space a context can hold, and no LLR beat
  leaves without credit. At the end each context spends exactly the LLR credit
  its sink holds and no more, and is granted exactly its 64-vector reserve
  when it is enabled again.
* A context that is running, holds LLR credit that is not withheld, and has
  sent every sample of the group it waits on must deliver a beat within a
  bound. The bound takes the context's share of slots and QR cycles (its
  committed share, or its weight's part of what the committed accounts leave,
  capped by its ceiling), allows three 384-cycle QR jobs and one 16-vector
  group at that share, doubles it, divides it by the lowest TREADY ratio and
  adds two 16,384-cycle share windows and the 400-cycle issue-to-LLR budget.
  A ``RATE`` write lifts the context's deficits (``units.rst``, "Scheduler
  shares"), so a context whose commitment was removed gets the same bound as
  any other. A weight-1 context in the full build can have a bound of over a
  million cycles, so the watchdog is loose for such contexts. At seeds 1 to 3
  no wait came within 8.2% of its bound (6,500 of 79,304 cycles, full build,
  seed 3).
* A faulted context shows ``FAULT.AXI_ERR`` and its own ``IRQ_STATUS`` bit, and
  no other context's bit is ever set. Only the fault event is enabled, so
  ``o_irq`` may be high only while an error is armed or being recovered. The
  faulted context issues no further read.
* Drains and resets leave the registers they are specified to clear, the
  epoch, ``EVENT`` and the drop and protocol counters as specified. At the end
  every context is drained or reset, after which the ports stay quiet for
  2,000 cycles, ``STATUS.QUIESCED`` sets, ``POOLS`` is back to its value after
  reset and ``IRQ_STATUS`` is 0.

The run length is the plusarg ``+soak_cycles`` (cycles of traffic, 60,000 in
the full build and 400,000 in the reduced build by default), and
``+soak_trace=1`` prints every event with its cycle. ``make test`` runs
``test-top-soak`` and ``test-top-reduced-soak`` at the default length, and
``make measure-soak`` runs ``SOAK_CYCLES`` cycles for each of ``SOAK_SEEDS`` on
``SOAK_BUILD`` (1,000,000 cycles of seeds 1 to 4 on the full build by
default).

======== ========= ==================== ====== ============================================================
build    seeds     traffic per seed     result make target
======== ========= ==================== ====== ============================================================
reduced  1         400,000 cycles       passed ``test-top-reduced-soak``
full     1, 2, 3   60,000 cycles        passed ``test-top-soak`` with ``SEED`` 1, 2 and 3
reduced  1 to 10   2,000,000 cycles     passed ``measure-soak SOAK_BUILD=reduced SOAK_CYCLES=2000000``
full     1, 2, 3   1,000,000 cycles     passed ``measure-soak SOAK_SEEDS="1 2 3"``
======== ========= ==================== ====== ============================================================

The full-build runs of 1,000,000 cycles were made before the last changes to
``jmd_csr``, ``jmd_ctx`` and ``jmd_jobq_ctx`` and have not been repeated
since. The other rows are of the current tree.

The ten reduced runs compared 4,836,547 vectors in 67,854 blocks with the
model, through 836 drains, 1,926 resets and 755 AXI faults. The longest any
owed context waited for a beat was 33,478 cycles (seed 5, bound 1,826,234).
In the full build the longest wait was 213,530 cycles (seed 2), by a context
whose rate had gone from 15 to 0 and whose weight from 5 to 1. That run came
before a ``RATE`` write lifted the deficits. On this tree the longest wait at
seeds 1 to 3 was 21,391 cycles (full build, seed 2). On a loaded eight-core machine
``test-top-reduced-soak`` ran in 21 to 37 s, ``test-top-soak`` in 35 to 83 s,
a reduced run of 2,000,000 cycles in 1.5 to 4 minutes and a full-build run of
1,000,000 cycles in 11 to 13 minutes.

Known limitations
-----------------

Verilator 5.052 never counts an ``if`` or ``case`` arm that ends in a
``return`` statement, even when it runs. A small test design confirmed this
(a three-way ``case`` of returns called 100 times counts 0 on every arm). Such
arms stay in the figures as uncovered, and the report marks them
``(return arm)``. These are 15 lines, in ``vector_llrs`` of ``jmd_sched`` and
the saturating functions of ``jmd_sqrd_accum`` and ``jmd_sqrd_lane``, and one
branch in ``jmd_soft``. The issued-mode cross shows that all three arms of
``vector_llrs`` run. Whether the saturating arms run is unknown. Writing the
result to the function name instead of returning would make them measurable.

Only the full build at seed 1, with the macro models, is measured. The
reduced build, the unit testbenches and other seeds add nothing to these
figures. ``get_coverage()`` of a covergroup returns 0 in this Verilator, so
every figure is read from the coverage data.

Feature test plan
-----------------

Every feature and rule of ``interface.rst`` is listed below with the
top-level tests that check its outcome at the ports of ``jmd_top``, against
the bit-exact model where LLRs are involved. The last column says whether a
broken feature would fail one of those tests. Every test runs in
``make test`` on both builds unless the row says otherwise. The release tests
(``rel_*``) are in ``dv/tb/tb_tests_release.cpp``, the tests of the
committed region (``rate_removed``, ``iso_committed_all``, ``rate_refused``)
in ``dv/tb/tb_tests_shares.cpp``, and those of the QR engine's shares
(``qr_weight``, ``qr_ceiling``) in ``dv/tb/tb_tests_qr_share.cpp``. The tests
of the data ports (``ports_*``) are in ``dv/tb/tb_tests_ports.cpp``, and the
control tests (``ctl_stop``, ``ctl_commit``, ``ctl_quiesce``) in
``dv/tb/tb_tests_control.cpp``. The tests
of the register map and of resets in mid-traffic (``regs_map``, ``regs_axil``,
``reset_global_live``, ``reset_ctx_live``) are in
``dv/tb/tb_tests_regs_reset.cpp``, those of the read master and the LLR port
(``mem_*`` and ``llr_*`` but ``llr_window`` and ``llr_remainders``) in
``dv/tb/tb_tests_memory_llr.cpp``, and ``err_draining``, ``err_cutoff``,
``limit_deep``, ``llr_remainders`` and ``egress_shared`` in
``dv/tb/tb_tests_gaps.cpp``. The tests ``spec_*`` in ``dv/tb/tb_tests_spec.cpp``
check rules that the others leave open: the owner of a protocol error,
``CTX_CMD`` with ``RESET`` and another bit, mode fields at the build limits,
every event bit of every context in ``EVENT_EN`` and ``IRQ_STATUS``, every
reserved descriptor bit and low address bit, inputs of -32768 with noise
variances up to 0xFFFFFFFF, and drops and protocol errors of RESETTING and
DISABLED contexts. They were run at seeds 1 to 3 on both builds and passed,
and they are in the coverage figures above, which they did not change.

The tests ``rules_*`` in ``dv/tb/tb_tests_rules.cpp`` check the rules added
to the interface specification where it was silent: register accesses off a
word boundary and at unmapped bytes, ceilings up to 255, CFG and CFG_CLAMP
shadows that keep values out of range (``rules_regs``, ``rules_ceilings``),
``ENABLE`` with ``DRAIN``, ``RING_PROD`` past the ring while DISABLED and
writes undone after FAULTED (``rules_commands``), LLR credits granted in
every state and grants of 0 (``rules_credits``), vectors dropped for lack of
credit or split by a reset or drain, and statistics in DRAINING and FAULTED
(``rules_drops``), descriptors in flight at a drain, the read-ahead of two
and a reset that meets the end of a drain (``rules_drain``), and a reset in
the cycle of a fault and the work a reset discards (``rules_reset``). They
pass at seeds 1 to 3 on both builds, ``rules_drops`` since a dropped
``TLAST`` ends its block and ``rules_drain`` since the drain waits for the
descriptors read before it to be checked. All of them are merged in the
coverage figures above. The wrap of the statistics counters is not tested,
because 2^32 events take too long to simulate.

Every run of the harness also checks, whatever the test, that every LLR matches
the model, that ``TKEEP``, ``TLAST`` and ``TID`` are right, that no block is
lost, duplicated or given to another context, that no beat leaves without an
LLR credit, that no sample credit exceeds the space a context can hold, that
every read is aligned, within 4 KB, of an unused ID, at most eight in all and
within the context's ``AXI_LIMIT``, that every output refuses transfers in
the global reset, and that the ready outputs are high in the first cycle after
it. The table leaves these out unless a test is needed to reach them.

=============================================== ============================================ ==================================
feature or rule                                 tests                                        fails if broken
=============================================== ============================================ ==================================
sample stream, TDEST, TUSER markers             every test, ``protocol``,                    yes
                                                ``ports_smp_markers``
protocol errors counted (``STAT_PROTO``)        ``protocol``, ``ports_smp_markers``,         yes
                                                ``spec_proto_owner`` (TDEST mismatch and a
                                                partial vector broken by another context,
                                                counted on the first beat's context only)
``TUSER[0]`` ignored on second beats and        ``ports_smp_markers``                        yes
``TLAST`` on first beats
block markers after ENABLE and after a          ``ports_smp_markers``                        yes
context reset that cut a block
sample credits, reserve, clear                  ``burst``, ``rel_smp_space``,                yes
                                                ``corner_reset_access``
shared ceiling ``SMP_CEIL``, pool exhausted     ``rel_smp_space``, ``ports_smp_ceiling``     yes
shared pages of 16 only below 16 unspent,       ``ports_smp_ceiling``                        yes
freed pages refill the reserve first
a freed page is credited back only while the     ``ports_smp_partial``                        yes
unspent credit and that of a partial vector
stay within the reserve of 64
drops without credit (``STAT_DROP``)            ``rel_smp_space``, ``global_reset``          yes
drops of a FAULTED context                      ``ports_axi_resp``                           yes
AXI reads, IDs, order, interleave, 4 KB split   every test (memory model),                   yes
                                                ``mem_adversary``, ``mem_4k_align``
eight trackers in use                           ``rel_axi_limit``, ``mem_adversary``         yes on the full build, printed
                                                                                             only on the reduced one
``AXI_LIMIT``, lowered with reads in flight     ``multi``, ``rel_axi_limit``, ``mem_limit``  yes
``AXI_LIMIT`` to the cycle, a read counting     ``mem_limit``, ``limit_deep``                yes
until the cycle after its ``RLAST`` beat
at most three reads of one context counted at   ``limit_deep``                               no, the most counted per limit is
once, so ``AXI_LIMIT`` 4 to 8 holds none back                                                printed
``CTRL.QUIESCE``, ``STATUS.QUIESCED``           ``rel_quiesce``, ``global_reset``,           yes
                                                ``ctl_quiesce``
AXI error faults its own context only           ``axi_error``, ``ports_axi_resp``,           yes
                                                ``mem_err_beats``, ``err_draining``
error on the first, a middle or the last beat,  ``mem_err_beats``, ``err_draining``          yes
after a 4 KB split, on a descriptor
no read taken after t+2 for an error beat in    ``mem_err_beats``, ``err_cutoff`` (a read    yes
t, a read taken by then never withdrawn         due in each cycle from t-1 to t+7)
a fault moves DRAINING to FAULTED, issue        ``err_draining``, ``ctl_stop`` (DRAIN up to  yes
stops, packed words leave, no drain end         four cycles before the fault)
an error of a RESETTING context does not        ``mem_err_resetting``                        yes
fault it, also after a fault
no read presented once FAULTED                  ``ports_axi_resp``, ``err_cutoff``           yes
``EXOKAY`` is not an error                      ``ports_axi_resp``                           yes
``FAULT.DESC_ERR``, ``RING_CONS`` held          ``rel_desc_err``                             yes
``FAULT.RING_ERR``                              ``rel_ring_err``                             yes
``FAULT.LEN_ERR``, no vector past the           ``rel_len_err``                              yes, a faulted block may end
descriptor's length                                                                          without ``TLAST``
descriptors read in order, below the            ``rel_prod_in_force``                        yes
``RING_PROD`` in force
ring indices past 65535, a ring of 4096         ``rel_index_wrap`` (``measure-release``,     yes, not in ``make test``
                                                reduced build)
sorted QR, deficient and zero columns           every test, ``corner_singular``              yes
rotation, K-best, Schnorr-Euchner order         every test, ``corner_modes``                 yes
K smallest kept, tie-break                      ``corner_ties``                              yes
Nt 2 QPSK K 16 equals exhaustive max-log        ``exhaustive``                               yes, full build only
clamp, saturation, scaling, Gray mapping,       ``corner_saturation``, ``modes``,            yes
de-permutation                                  ``noiseless_qam``
every Nr, Nt, modulation and K                  ``corner_modes``, ``modes``                  yes
double-buffered channel state                   ``bank_reuse``, ``corner_reset_stages``      yes, ``bank_reuse`` full build only
group eligibility (channel, egress space)       ``rel_smp_space``, ``withhold``,             yes
                                                ``iso_egress_align``
LLR packing, ``TKEEP``, ``TLAST``, ``TID``      every test, ``iso_short_last``               yes
every number of LLRs in a last beat, for        ``llr_remainders``                           yes
every Nt and modulation
an LLR beat held unchanged while ``TREADY``     every ``ports_*`` test, ``llr_stall``,       yes
is low                                          ``llr_reset_cut``
LLR credits, one beat at a time                 ``llr_window``, ``trickle``,                 yes
                                                ``trickle_heavy``
LLR credits 65535 ahead                         ``rel_llr_credit_max``                       yes for a count of 15 bits or
                                                                                             fewer
one sink withholding credits                    ``withhold``, ``iso_egress_align``           yes
egress reserves and ceiling, ``EGR_RSV``        ``iso_egress_align``, ``iso_egr_rsv``,       yes, the pending-mode rule on the
                                                ``reconfig``, ``ports_egr_ceiling``,         full build only
                                                ``llr_egress_short``, ``egress_shared``
egress shared ceiling and pages left free       ``ports_egr_ceiling``, ``egress_shared``     yes
no group issued before its egress pages are     ``llr_egress_short`` (reserves alone),       yes, as far as the ports show the
free, several contexts on one shared pool       ``egress_shared``                            pages a context holds
a context on its reserve alone progresses       ``egress_shared``                            yes
while others hold every shared page
weighted shares (``WEIGHT``)                    ``rel_weights``, ``iso_fairness``,           yes, 8:4:2:2 and odd lengths only
                                                ``iso_fairness_odd``                         in ``measure-isolation``
committed share of slots                        ``rel_committed``, ``iso_committed``         yes, ``iso_committed`` in
                                                                                             ``measure-isolation`` only
every context committed, terms ``2 R + 3`` at   ``iso_committed_all``                        yes
the limit of 512, lowest ceilings allowed
``RATE`` set back to 0, next group within       ``rate_removed``                             yes
``64 (NUM_CTX + 2)`` cycles
``RATE`` writes outside the committed region    ``rate_refused``                             yes
refused, ``EVENT.RATE_ERR``, in every state
committed share of QR time                      ``iso_qr_share``                             ``measure-isolation`` only
weighted share of QR time (``WEIGHT``)          ``qr_weight``                                yes, fails today (known issue)
ceiling share of slots                          ``rel_ceiling``                              yes
ceiling share of QR time                        ``qr_ceiling``                               yes, full build only, fails
                                                                                             today (known issue)
configuration commit, pending, busy             ``reconfig``, ``rel_commit_race``,           yes
                                                ``ctl_commit`` (while DISABLED)
context states, enable, drain, reset            ``ctx_reset``, ``drain``, ``rel_drain``,     yes
                                                ``rel_regs``, ``corner_reset_stages``,
                                                ``ctl_stop``
no descriptor read while DRAINING, drain        ``rel_drain``                                yes
waits for LLR credits, RESET while DRAINING
descriptors read before a DRAIN checked in      ``rules_drain``                              yes
ring order, a bad one faults the context
before the drain's clear and abort
commands that do not apply are ignored          ``rel_regs``, ``rel_ring_err``,              yes
                                                ``corner_reset_access``, ``ctl_stop``
epoch                                           ``ctx_reset``, ``rel_regs`` (wraps),         yes
                                                ``ctl_quiesce`` (second RESET)
statistics ``STAT_*``, ``STAT_CLR``             every test (``finish_clean``), ``rel_regs``  yes
                                                ``ctl_stop`` (kept by a drain or reset),
                                                ``ctl_commit`` (``STAT_BLK``)
register reset values, ranges, RO fields,       ``regs``, ``rel_regs``, ``regs_map``         yes
strobes, unmapped addresses, while-disabled
``EVENT`` W1C, ``EVENT_EN``, ``IRQ_STATUS``,    ``regs``, ``rel_regs``, ``axi_error``,       yes
``o_irq``                                       ``rel_w1c_race``, ``ctl_commit``
cycle a write takes effect and a read samples   ``regs_timing_clear``, ``regs_timing_cmd``,  yes
                                                ``regs_timing_reset``, ``rel_w1c_race``,
                                                ``regs_axil``
cycle each event is set                         ``rel_event_timing`` (CFG_ERR, CFG_BUSY,     yes
                                                RSV_ERR, DRAIN_DONE), ``rel_w1c_race``
                                                (FAULT), ``corner_reset_access``
                                                (RESET_DONE), ``rate_refused`` (RATE_ERR)
``POOLS``                                       ``rel_smp_space``, ``iso_egr_rsv``,          yes
                                                ``iso_egress_align``
global reset, first cycle after it              ``global_reset``, ``corner_reset_access``,   yes
                                                ``reset_global_live``
context reset in mid-traffic, first cycle       ``ctx_reset``, ``corner_reset_access``,      yes
after it                                        ``corner_reset_stages``, ``reset_ctx_live``
reset frees sample and egress space             ``rel_reset_frees``                          yes
LLR abort after a reset cuts a block, no beat   ``ports_llr_reset``, ``llr_reset_cut``,      yes
until ENABLE, no credit spent on a discarded    ``soak``
beat
a block whose every vector is dropped faults    ``rules_dropped_block``                      yes
with ``LEN_ERR`` after the groups ahead
a priori LLRs in every mode, extrinsic output   ``apri_modes``, ``apri_mixed``               yes
a priori LLRs of 0 give the unflagged LLRs      ``apri_zero``                                yes
Nt 2, QPSK, K 16 equal to exhaustive max-log    ``apri_exhaustive`` (full build)             yes
with a priori LLRs
a priori LLRs of +127, -127 and -128            ``apri_saturate``                            yes
flagged and unflagged blocks, mode change       ``apri_mixed``                               yes
a flagged group waits for its a priori beats    ``apri_withheld``                            yes
a priori blocks ending on a half word           ``apri_halfword``                            yes
drain discards stored a priori blocks           ``apri_drain``                               yes
``APRI_ERR``: short, long, partial last beat,   ``apri_length``                              yes
fifth block end, ``STAT_APR_LEN``
a priori beats without credit dropped,          ``apri_drops``                               yes
``STAT_APR_DROP``
one decoder withholding a priori LLRs           ``apri_withhold``                            yes
a priori credit clear at a context reset        ``apri_ctx_reset``                           yes
global reset, a priori beat in the first cycle  ``apri_global_reset``                        yes
rate and latency with every context flagged     ``apri_rate16``, ``apri_latency``,           yes
                                                ``apri_latency_loaded``
=============================================== ============================================ ==================================

The rows of the table of concurrent requests:

=============================================== ============================================ ==================================
case                                            tests                                        result
=============================================== ============================================ ==================================
W1C to EVENT as hardware sets the bit           ``rel_w1c_race``                             passes
STAT_CLR as a counter increments                ``rel_statclr_race``                         passes
CFG_COMMIT as the pending descriptor is read    ``rel_commit_race``                          passes
RING_PROD written while descriptors are read    ``rel_prod_in_force``                        passes
RESET while the context's QR job runs           ``corner_reset_stages``                      passes
RESET in the cycle a fault is raised            ``rel_reset_fault``                          passes
RING_PROD or commit while DRAINING or           ``rel_drain`` (DRAINING),                    passes
RESETTING, undone at completion                 ``regs_timing_reset`` (RESETTING),
                                                ``ctl_stop`` (both, in the first DISABLED
                                                cycle of a drain)
two contexts' credit messages                   every test with several contexts             passes, a lost message shows only
                                                                                             as a hang
a fault on a FAULTED context                    ``rel_ring_err``                             passes
CTX_CMD in the cycle before the state changes   ``corner_reset_access``                      passes
EGR_RSV written while a commit is pending       ``iso_egr_rsv``                              passes, full build only
=============================================== ============================================ ==================================

The race tests place an access in a chosen cycle with the AXI4-Lite jitter
off, measure first when the hardware's own change shows at the ports or in a
register, and then check each side of the collision cycle. For example,
``rel_statclr_race`` finds the first cycle ``I`` in which a read shows a
dropped vector in ``STAT_DROP``, and then expects the count to survive a
STAT_CLR performed in ``I-2`` and to read 0 after one performed in ``I-1``.

The tests of the committed region count slots from the vector issues that
the latency monitor reports to the harness, so a share is measured where the
scheduler grants it rather than at the LLR port. ``iso_committed_all`` checks
the 16,384-cycle windows starting every 16 cycles once every context has left
two blocks, because the first QR jobs of all contexts are due at once, and
prints the windows from the first block on without checking them.
``rate_removed`` counts its wait from the cycle in which the ``RATE`` write
takes effect, two cycles after its address and data were accepted, to the
issue of the first vector of the context's next group.

The QR share tests give every context one-vector blocks at the largest
``Nr`` and ``Nt`` of the build, so every block is one QR job of the same
length and the engine, not the pipeline, is the shared resource. They count
jobs with ``STAT_QR``, read at both ends of a 16,384-cycle window. A job's
length in QR cycles is not visible at the ports, so it is taken as the
window's cycles per job, and never more than the time of a lone job from the
end of its channel read to ``STAT_QR`` counting it. That time is 364 cycles
in the full build and 178 in the reduced one, as ``test-top-qr_weight`` and
``test-top-reduced-qr_weight`` print it. ``qr_weight`` runs four contexts, one at
weight 16, and needs at least 40% of the jobs for it, because its next job
is ready only about one job after its own grant, so it can take at most
every other job. ``qr_ceiling`` runs 16 contexts and ceilings ``C`` of 24,
48, 76 and 87 on the weight-16 context, which its weight would give 16/31 of
the engine. It checks the ceiling row of the Shares table, and as a lower
bound ``C/256`` of the window less two jobs, the shortfall allowed to a
committed context in the QR account.

The error tests answer a read with SLVERR or DECERR in a chosen cycle.
``err_cutoff`` holds the descriptor reads of two blocks of an idle context.
Releasing the first makes the context take the channel read of that block a
fixed number of cycles later (6 in both builds), so with the second answering
an error in cycle t, the channel read falls due in any chosen cycle from t-1
to t+7. At seeds 1 to 3 on both builds (``test-top-err_cutoff`` and
``test-top-reduced-err_cutoff``) the read was taken in every round in which it
fell due at t+2 or earlier and in none from t+3 on, and ``CTX_STATE`` first
showed FAULTED at t+5 at the latest. ``err_draining`` keeps its victim
DRAINING on withheld LLR credits while a read taken before the DRAIN is held in
memory, and answers it with an error well into the drain (116 to 804 cycles
after the DRAIN took effect at seeds 1 to 3 of ``test-top-err_draining`` and
``test-top-reduced-err_draining``).

``limit_deep`` runs ``AXI_LIMIT`` 1 to 8 at once, with one- and two-vector
blocks whose channel blocks all cross a 4 KB line and memory latencies of up to
600 cycles. At seeds 1 to 3 on both builds (``test-top-limit_deep`` and
``test-top-reduced-limit_deep``) no context had more than three reads
counting, and only limits 1 and 2 ever held a read back. The block reads two
descriptors ahead and fetches one channel block at a time, so a limit of 3 or
more leaves a context's reads as they are. Three reads count together only a
few times in a run, so the first phase runs on in steps of 5,000 cycles, up to
16 steps, until limits 1 to 3 have been reached and 1 and 2 have held a read
back. Seed 4 of ``test-top-limit_deep`` needed 35,000 more cycles. Seeds 1 to 3
and 5 of it and seeds 1 to 7 of ``test-top-reduced-limit_deep`` needed none.

``egress_shared`` counts the pages each context holds from the ports. Its
groups take words in order from their issue (reported by the latency monitor),
and a page is free once the beats holding the last LLR of each of its 16 words
were accepted. The checks allow two words more for the output register. The
delay is counted from the first cycle the ports showed the group's pages free,
within the context's reserve and ceiling and the free part of the pool, to its
issue. In the first phase every sink withholds for stretches, and in the
second the pool is held by withholding sinks while two contexts run on their
reserves alone. At seeds 1 to 3 no group issued before the ports showed its
pages free, even without the allowance.

======= ==== ============================= =============================
build   seed first phase: groups held      second phase: groups held
             back, median, max (cycles)    back, median, max (cycles)
======= ==== ============================= =============================
full    1    61, 62, 880                   10, 8, 50
full    2    91, 41, 552                   14, 6, 33
full    3    143, 36, 403                  16, 7, 28
reduced 1    42, 8, 112                    26, 6, 40
reduced 2    48, 6, 149                    20, 6, 24
reduced 3    38, 8, 150                    25, 6, 40
======= ==== ============================= =============================

The figures were measured by ``test-top-egress_shared`` and
``test-top-reduced-egress_shared``.

Besides the rows marked "no" above, the top level does not test that
descriptors are read at most two ahead. ``ctl_stop`` performs a DRAIN in each
cycle from four before to two after the cycle in which a fault is raised, and
the context ends FAULTED every time. ``rel_index_wrap`` takes about 5.5
million cycles (220 to 370 s) and runs only through ``make measure-release``.
