Juvisy-MUD coverage
===================

We measure code coverage of the RTL and the hits of the test plan's cover
points on the full build of ``jmd_top``, driven by the top-level C++ harness
tests. Every figure in this document was measured by ``make coverage``.

How it is measured
------------------

The harness library of the full build (``dv/harness/tb.mk``) is verilated with
``--coverage-line`` and ``--coverage-user``, so every run of a full-build
top-level test writes its coverage data next to its log. Verilator's line
coverage also gives the branch points (``if``/``else`` arms and both sides of
``?:``), which is the branch coverage we report. Toggle coverage is not
collected. The reduced build carries no coverage.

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

Measured by ``make coverage`` on the current tree. The 17 tests other than
``llr_window`` passed. The test ``llr_window`` failed (its watchdog saw no
data move for 20,000 cycles with a block of context 1 outstanding), so its
coverage is not included. It is in ``KNOWN_FAIL``, so the target reports it
but does not fail on it.

======================================== ===================== =====================
figure                                   lines                 branches
======================================== ===================== =====================
each statement once, after exclusions    98.57 % (2280/2313)   97.64 % (951/974)
each parameterization, after exclusions  98.54 % (2155/2187)   96.49 % (2750/2850)
each parameterization, no exclusions     76.73 % (2390/3115)   94.28 % (2998/3180)
======================================== ===================== =====================

The first row is the one held against the 90 % target. The last row is what
``verilator_coverage --report summary`` gives for ``rtl.dat``. Its low line
figure comes mostly from the macro-planning functions of ``jmd_ram_sp``, which
has many parameterizations and whose functions never run in simulation (see
Exclusions).

Per unit, after exclusions:

============================ ==================== ====================
file                         lines                branches
============================ ==================== ====================
``common/jmd_cmul.sv``       100.00 % (3/3)       100.00 % (7/7)
``common/jmd_fifo.sv``       100.00 % (5/5)       100.00 % (8/8)
``common/jmd_ram_1r1w.sv``   100.00 % (1/1)       100.00 % (4/4)
``common/jmd_ram_sp.sv``     100.00 % (1/1)       100.00 % (4/4)
``common/jmd_rr_arb.sv``     100.00 % (6/6)       100.00 % (6/6)
``jmd_axi_rd.sv``            100.00 % (29/29)     96.67 % (29/30)
``jmd_bitonic_merge.sv``     100.00 % (2/2)       100.00 % (2/2)
``jmd_bmrg.sv``              100.00 % (44/44)     100.00 % (28/28)
``jmd_chst.sv``              100.00 % (32/32)     100.00 % (2/2)
``jmd_chst_bank.sv``         100.00 % (13/13)     100.00 % (18/18)
``jmd_csr.sv``               100.00 % (102/102)   96.55 % (56/58)
``jmd_csr_axil.sv``          100.00 % (12/12)     100.00 % (20/20)
``jmd_ctx.sv``               100.00 % (71/71)     91.67 % (22/24)
``jmd_egress.sv``            100.00 % (109/109)   98.72 % (77/78)
``jmd_egress_out.sv``        100.00 % (52/52)     100.00 % (26/26)
``jmd_egress_pack.sv``       100.00 % (26/26)     97.22 % (35/36)
``jmd_ingress.sv``           100.00 % (102/102)   100.00 % (76/76)
``jmd_ingress_credit.sv``    100.00 % (53/53)     92.86 % (13/14)
``jmd_ingress_rx.sv``        100.00 % (17/17)     95.00 % (19/20)
``jmd_jobq.sv``              100.00 % (22/22)     100.00 % (14/14)
``jmd_jobq_ctx.sv``          100.00 % (33/33)     100.00 % (54/54)
``jmd_lvl.sv``               100.00 % (160/160)   100.00 % (34/34)
``jmd_merge_cell.sv``        no line points       100.00 % (4/4)
``jmd_page_pool.sv``         100.00 % (21/21)     100.00 % (18/18)
``jmd_rot.sv``               93.44 % (57/61)      100.00 % (33/33)
``jmd_rsqrt.sv``             100.00 % (12/12)     95.83 % (23/24)
``jmd_rsqrt_table.sv``       99.48 % (578/581)    no branch points
``jmd_sched.sv``             98.04 % (150/153)    95.00 % (57/60)
``jmd_sched_share.sv``       94.52 % (69/73)      86.67 % (26/30)
``jmd_soft.sv``              100.00 % (77/77)     94.00 % (47/50)
``jmd_sqrd.sv``              95.24 % (60/63)      98.21 % (55/56)
``jmd_sqrd_ctrl.sv``         100.00 % (156/156)   97.92 % (47/48)
``jmd_sqrd_dp.sv``           93.33 % (84/90)      100.00 % (46/46)
``jmd_sqrd_lane.sv``         87.76 % (43/49)      100.00 % (2/2)
``jmd_sqrd_scalar.sv``       88.57 % (31/35)      96.43 % (27/28)
``jmd_sqrd_tree.sv``         100.00 % (5/5)       no branch points
``jmd_sqrd_wb.sv``           100.00 % (41/41)     100.00 % (10/10)
``jmd_top.sv``               100.00 % (1/1)       100.00 % (2/2)
============================ ==================== ====================

Cover points
------------

Each cover point is a ``cover property`` of ``jmd_cover_points`` and counts
the cycles in which its condition holds. The table gives the totals over the
passing tests.

============================== ========================================== ====== ==========================
cover point                    counts a cycle in which                    hits   tests that hit it
============================== ========================================== ====== ==========================
``c_metric_saturated``         a valid survivor leaves a level stage      9090   12 tests, not smoke, burst,
                               with metric ``METRIC_SAT``                        drain, protocol, regs
``c_zero_column``              the QR takes a pivot whose norm is below   0      none
                               ``QR_RANK_MIN`` (deficient column)
``c_bank_draining_to_loading`` a bank steps from DRAINING to LOADING      132    10 tests
``c_axi_out_of_order``         a read burst starts before an older        214    15 tests, not latency
                               burst has started                                 or regs
``c_axi_interleaved``          a beat arrives while another burst is      636    11 tests
                               part way through
``c_axi_slverr``               a read beat carries SLVERR                 1      axi_error
``c_ctx_reset_in_flight``      a context enters RESETTING with issued     1      ctx_reset
                               vectors not yet out of ``jmd_soft``
``c_credit_withheld``          a beat of one context leaves while         800    withhold
                               another has no LLR credit and words ready
``c_partial_last_beat``        the last LLR beat of a block leaves with   166    12 tests
                               ``TKEEP`` not all ones
============================== ========================================== ====== ==========================

The covergroup ``cg_issue`` samples every issued vector and crosses its
modulation, K and Nt (3 x 3 x 7 bins). 40 of the 63 combinations were issued.
The 23 never issued are:

========== ==================== ======================== ======================
modulation K 4                  K 8                      K 16
========== ==================== ======================== ======================
QPSK       Nt 3, 6, 8           Nt 5, 6, 8               Nt 3, 7
16QAM      Nt 2, 6              Nt 3, 5, 7, 8            Nt 5, 6, 7
64QAM      Nt 6                 Nt 2, 3, 5, 7            Nt 6
========== ==================== ======================== ======================

Both gaps fail the target. A test with a rank-deficient channel (a zero column
in ``H``) would reach ``c_zero_column``, and a test that walks the missing
modes, one block each, would close the cross.

Exclusions
----------

The exclusions live in ``dv/coverage/exclusions.txt``, one section per
exclusion with its reason. A section marked ``unreachable`` fails the target
if any of its points is ever hit, so a wrong reason cannot go unnoticed.

=================================== ======= ==============================================
exclusion                           points  reason
=================================== ======= ==============================================
assertion helpers                   83      code inside ```ifndef SYNTHESIS`` only feeds
                                            assertions (79 of the points were hit)
``jmd_ram_sp`` macro planning       31      constant functions called only in
                                            ``localparam`` expressions, so they run at
                                            elaboration
``jmd_ram_1r1w`` macro planning     17      as above
``jmd_bmrg`` list sizes             5       ``list_len`` and ``tree_layers``, called only
                                            in elaboration-time expressions
``jmd_rot`` left terms              1       the arm for a term beyond the feeds is live
                                            only in the reduced build (``TERMS`` is 9,
                                            ``HALF_FEEDS`` is 8)
``jmd_rot`` pair padding            1       ``PAIRS`` is 2 in the full build, so the
                                            padding arm is live only in the reduced build
``jmd_cmul`` conjugate              1       ``CONJ_A`` is 0 in the only instance
=================================== ======= ==============================================

Uncovered code
--------------

The report lists every uncovered line and branch. These are the groups, with
the stimulus we expect would reach them:

================================================ ==================================================
uncovered                                        stimulus
================================================ ==================================================
``jmd_sqrd_scalar`` zero and saturated ``R_kk``, a channel with a zero column, which also hits
``jmd_rsqrt_table`` default (input 0)            ``c_zero_column``
``jmd_sqrd`` zero noise variance                 a descriptor with noise variance 0
                                                 (``nv_override``)
``jmd_sqrd_scalar`` saturated sigma              a very large noise variance
``jmd_sqrd`` stale job                           a context reset while its QR runs
``jmd_rot`` saturated ``z``                      samples large against the channel
``jmd_soft`` scale shift 0                       a channel and ``LLR_SCALE`` that give a
                                                 soft-output shift of 0
``jmd_csr`` RATE write, ``jmd_sched_share``      any test that sets ``RATE``, with enough traffic
commit tier and bucket limits                    to fill the buckets
``jmd_csr`` SMP_CEIL write while disabled        a register test that writes ``SMP_CEIL``
``jmd_ctx``, ``jmd_sched`` length fault          a block whose samples disagree with the
                                                 descriptor length
``jmd_axi_rd`` flush with a read outstanding     a context reset while a descriptor or channel
                                                 read is in flight
``jmd_ctx`` wait on ingress and egress,          resets and drains while samples are arriving
``jmd_egress_pack``, ``jmd_ingress_rx``,         or LLRs are being packed
``jmd_ingress_credit`` flush arms
``jmd_sched`` abort of a running group           a context reset or fault while a group is
                                                 being issued
``jmd_egress`` reserve sum equal to the pool     ``EGR_RSV`` settings that take every page
``jmd_rsqrt`` Newton-step carry,                 not analysed
``jmd_sqrd_ctrl`` OP_Q without last
``jmd_sched_share`` weight 0 or above 16         not reachable from ``jmd_top``, because the
                                                 CSR refuses such writes, only from the unit
                                                 testbench
================================================ ==================================================

Known limitations
-----------------

Verilator 5.052 never counts an ``if`` or ``case`` arm that ends in a
``return`` statement, even when it runs. A small test design confirmed this
(a three-way ``case`` of returns called 100 times counts 0 on every arm). Such
arms stay in the figures as uncovered, and the report marks them
``(return arm)``. These are 15 lines, in ``vector_llrs`` of ``jmd_sched`` and
the saturating functions of ``jmd_sqrd_dp`` and ``jmd_sqrd_lane``, and one
branch in ``jmd_soft``. The issued-mode cross shows that all three arms of
``vector_llrs`` run. Whether the saturating arms run is unknown. Writing the
result to the function name instead of returning would make them measurable.

Only the full build at seed 1 is measured. The reduced build, the unit
testbenches and other seeds add nothing to these figures. ``get_coverage()``
of a covergroup returns 0 in this Verilator, so every figure is read from the
coverage data.
