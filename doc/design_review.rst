Design review
=============

The design was reviewed against the requirements before the RTL was written,
by working concrete cases through it. The cases were operations meeting on
the same state, full queues, errors and resets in mid-operation, and budgets
worked out again from the figures. A second set of cases came later. Each
finding below was checked and the design changed as its fix column states.
The last column names the test or run that covers the finding and says
whether it has been run.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - One context with blocks of 200, 40 and 200 vectors all buffered. Block 2
       maps to bank 0 while block 0 still drains and the bank still reads
       READY, so block 2 would be detected with block 0's channel.
     - serious
     - Bank states FREE, LOADING, READY, DRAINING with the block sequence
       number. A group issues only from a READY bank whose number matches.
     - ``test-top-bank_reuse`` (blocks of 200, 40 and 200 buffered, every LLR checked) passes. The scheduler asserts that it issues only from a READY bank with a matching sequence number.
   * - 2
     - One context, 16 x 8, blocks of 96. The next QR waited for the old bank
       to free, then for the fetch, so the context reached about 70% of full
       rate.
     - serious
     - Channel blocks are fetched ahead into a per-context buffer. The QR may
       start on a DRAINING bank, and each store's write waits only for that
       store's release.
     - ``test-top-rate_one_ctx`` measures 4.000 cycles per vector for one context at Nr 16, Nt 8 with 96-vector blocks, and passes.
   * - 3
     - A commit between a channel fetch and its QR made the QR use the new
       mode on the old fetch.
     - serious
     - The mode is bound to the descriptor when it is read and travels with
       the job into the bank.
     - ``test-top-reconfig`` (commits between doorbells and while jobs are staged, every LLR checked) passes.
   * - 4
     - Nt 2, QPSK, 81-vector blocks with a withholding decoder. A one-vector
       last group was counted as one beat but filled a whole word.
     - serious
     - Egress space is reserved, counted and released in words, each group
       rounded up to whole words.
     - ``test-top-iso_short_last`` runs Nt 2, QPSK, 81-vector blocks with credits withheld and then granted one beat at a time. Every LLR matches and the reserve takes exactly the expected vectors again once idle. It passes on both builds.
   * - 5
     - Reduced build with one beat per vector: a full-rate credit burst writes
       one word per cycle into a memory that takes writes on even cycles.
     - serious
     - A vector is two beats in every build.
     - ``test-top-burst`` and ``test-top-reduced-burst`` send a credit burst at full bus rate and check TREADY every cycle. Both pass.
   * - 6
     - A drain in mid-block never finished because DRAINING contexts were not
       eligible.
     - serious
     - Groups are eligible in RUNNING and DRAINING.
     - ``test-top-drain`` drains a context in mid-block and passes.
   * - 7
     - A context reset cleared the downstream credit count, losing credits the
       decoder had granted.
     - serious
     - The LLR credit count is kept across a context reset.
     - ``test-top-ctx_reset`` resets a context with credits outstanding in both directions and passes.
   * - 8
     - A channel fetch with SLVERR left a staging slot that the QR engine
       waited on forever. A reset during QR let the late write-back mark a
       bank READY with the old channel.
     - serious
     - Jobs carry the epoch. Jobs in error are never offered, stale jobs are
       retired without write-back, and a reset completes only when none of
       the context's work remains.
     - ``test-top-axi_error`` (SLVERR on a channel fetch while other contexts run) and ``test-sqrd-full`` (stale jobs, 17 of them during write-back) pass.
   * - 9
     - A naively sorted level stage took about 32 cycles, so latency was
       about 610 cycles against 400.
     - serious
     - Stage budget of 18 cycles with compare stages packed per cycle and a
       merge tree. One stage is synthesized and timed early.
     - ``make syn-stage``: one full-build stage meets 400 MHz at the slow corner after synthesis (+747.8 ps for stage 15, ideal clock, no layout). The pair latency is 16 cycles. ``test-top-latency`` measures at most 348 cycles from group issue to the last LLR beat for a 16-vector group at K 16.
   * - 10
     - A context committed to 25% with a small egress reserve got about 19%
       while 15 contexts flooded the shared pool.
     - serious
     - Reserve sizing rule checked at commit, reserves may not sum past the
       pool, default ceiling half the shared pool.
     - Reserve rule checked at commit by ``test-csr``. ``test-top-iso_committed`` (``make measure-isolation``) gives the committed context 25.24% in its worst 16,384-cycle window against 15 flooding contexts.
   * - 11
     - The reduced build was too large to route in 24 GB.
     - serious
     - Multiplier counts scale with NR_MAX x NT_MAX, and layout runs unit by
       unit where needed.
     - ``make pnr`` runs the reduced build unit by unit. See the README for what completed.
   * - 12
     - Fairness read as 3% of each share allows less than one group for a
       12.5% share.
     - serious
     - The target is read as 3 percentage points of the weight's fraction.
       The test reports both readings.
     - ``test-top-iso_fairness`` and ``test-top-iso_fairness_odd`` (``make measure-isolation``) measure 8:4:2:2 through the top over every 16,384-cycle window: worst 0.02 points with block lengths that are multiples of 16 and 0.66 points (5.1% of the share) with lengths that are not.
   * - 13
     - Interleaved beats of two vectors left a context misaligned for the
       rest of its block.
     - minor
     - TUSER[1] marks each vector's first beat and the ingress
       resynchronizes on it.
     - ``test-top-protocol`` passes.
   * - 14
     - Sixteen 5-page egress reserves against a 64-page pool.
     - minor
     - A reserve write that would sum past the pool is refused with
       ``EVENT.RSV_ERR``, and the old reserve stays.
     - ``test-csr`` checks the pool-sum rule and passes.
   * - 15
     - The search applied R to odd-integer symbols while the MMSE extension
       assumed unit-energy symbols, so the regularization was 42 times too
       large at 64QAM and level 5 beat a noiseless level 7.
     - serious
     - H is defined per unit-energy symbol, and the stored R is scaled by
       1/sqrt(2), 1/sqrt(10) or 1/sqrt(42) for the modulation.
     - ``test-model`` (noise-free detection in every mode) and ``test-top-noiseless_qam`` (16QAM and 64QAM, every decision checked) pass.
   * - 16
     - Egress space counted in words but allocated in pages: sixteen
       contexts misaligned by a one-vector block needed 80 pages from 64.
     - serious
     - Pages are counted against reserve and ceiling and every page a group
       will touch is allocated at issue. The minimum reserve is
       ceil(G/16) + 1 pages.
     - ``test-top-iso_egress_align`` gives sixteen contexts their minimum reserves, misaligns each by a one-vector block with credits withheld, and fills each reserve. Every context issues exactly what its reserve holds and every LLR matches once the credits return. It passes on both builds.
   * - 17
     - A context reset in mid-block left the decoder with an open block that
       absorbed the next one.
     - serious
     - An abort message per context on the LLR side, sent after the last old
       beat.
     - ``test-top-ctx_reset`` checks that the abort is sent and the next block is delivered whole. It passes.
   * - 18
     - A second commit could overwrite a pending configuration that a posted
       descriptor still needed.
     - serious
     - Such a commit is rejected with CFG_BUSY, and CFG_STATUS shows the
       pending state.
     - ``test-csr`` and ``test-top-reconfig`` check the CFG_BUSY rule. Both pass.
   * - 19
     - A global reset of the detector alone lost decoder credits, regranted
       the sample reserve over old credits and took stale AXI read data as
       a descriptor.
     - serious
     - ``o_active`` tells the neighbours to clear credits and open blocks,
       and software quiesces the AXI master before a global reset.
     - ``test-top-global_reset`` quiesces, resets in mid-traffic with the neighbours following ``o_active``, and accesses every port in the first cycle after reset. It passes.
   * - 20
     - The channel fetch started only at the QR grant, so one context with
       96-vector blocks reached 88% of full rate.
     - serious
     - The channel block is fetched into the context's buffer as soon as its
       descriptor is read, and the QR is granted only when it is buffered.
     - ``test-top-rate_one_ctx`` (see finding 2) passes.
   * - 21
     - A decoder that grants one credit and waits for that beat hung its
       context, because a 256-bit word left only on two credits.
     - serious
     - A word's first beat leaves on one credit and its second on a later
       one, and the word is released after both.
     - ``test-top-llr_window`` (both builds), ``test-top-trickle`` and ``test-top-trickle_heavy`` (other contexts at 4.000 and 3.972 cycles per vector while one trickles) and ``test-pool`` pass.
   * - 22
     - A committed context got 24.6% in its worst 16,384-cycle window,
       because a committed group waits behind the group in progress.
     - serious
     - The committed bucket fills 1.5/256 of a slot per frame faster than
       the programmed rate, and a refill pick skips contexts a quantum in
       debt. ``RATE`` 64 still means 25%.
     - ``test-sched`` and ``test-top-iso_committed`` (worst window 25.24%) pass.
   * - 23
     - An ``EGR_RSV`` write could lower a reserve below the minimum of the
       configuration in force, leaving an issued group without space.
     - serious
     - Such a write is refused with ``EVENT.RSV_ERR`` and the old reserve
       stays. A pending configuration's minimum is checked too.
     - ``test-csr``, ``test-top-iso_egr_rsv`` and ``test-top-reconfig`` pass.
   * - 24
     - A lowered ``AXI_LIMIT`` allowed one more read in its first cycle,
       because the limit was compared a cycle late.
     - minor
     - The outstanding count is compared with the limit of the same cycle.
       Reads above a lowered limit complete, and no new one starts until
       the count is below it.
     - ``test-axi`` lowers a limit below the reads in flight and checks every grant. ``formal-axi-ctx4`` proves ``p_limit``.
   * - 25
     - A ``CTX_CMD`` ENABLE written in the last RESETTING cycle took effect
       one cycle later, in DISABLED.
     - minor
     - A command is judged against the state of the cycle in which the
       write is performed.
     - ``test-csr`` and ``test-top-corner_reset_access`` (an access, a sample beat and a credit in the first cycle after each reset) pass.
   * - 26
     - One context of one-vector blocks beside a committed context could take
       the QR engine from it.
     - serious
     - QR grants are charged with actual QR cycles to the same shares in
       their own accounts.
     - ``test-top-iso_qr_share`` (``make measure-isolation``) passes. ``test-sched`` shows the committed share over a run and allows a window to fall up to two jobs short (listed in the README).
   * - 27
     - A context that had lived on a committed share of 25% had its deficit
       at the floor. With its ``RATE`` set back to 0 it went 213,530 cycles
       without a slot in a full-build soak, waiting for 17 rounds of the
       weighted shares.
     - serious
     - A ``RATE`` write that changes either field gives the context one unit
       of credit in both accounts if it is in debt, so it is served in its
       next turn of the credit round robin.
     - ``test-sched`` clears the ``RATE`` of a context at 25% and weight 1
       among 15 flooding contexts of weight 16, eight times, and passes with
       570 cycles at worst against the bound of 1,152.
       ``test-top-rate_removed`` does the same through ``jmd_top`` and
       passes, 552 cycles at worst in the full build (bound 1,152) and 183 in
       the reduced build (bound 384).
   * - 28
     - The committed-slot guarantee held only while the committed shares
       added up to at most 75%. At about 98% a context committed to 25% got
       24.32% in its worst window, and nothing stopped software from
       programming that.
     - serious
     - The committed shares plus 1.5 for each committed context may add up
       to 256 (the sum of ``2 R + 3`` at most 512), and a committed context's
       ceiling must be 0 or at least ``R + 2``. ``jmd_csr`` refuses a
       ``RATE`` write outside that region with ``EVENT.RATE_ERR``. Committed
       picks go to the context owed the most tokens, so a large commitment
       does not wait behind a round of small ones.
     - ``test-csr`` checks the refusals at and past the bound, in DISABLED
       and RUNNING, and the interrupt, and passes. ``test-sched`` commits all
       16 contexts with the sum at 512 (one at 25%) and passes, every context
       at least 0.12 points above its share in its worst window.
       ``test-top-iso_committed_all`` commits every context with the sum at
       512 and passes, each context at 1.009 of its rate or more in its worst
       window. ``test-top-rate_refused`` checks the refusals, the register
       left unchanged, ``EVENT.RATE_ERR`` and ``o_irq``, and passes.
   * - 29
     - The egress reservation of ``jmd_sched`` was combinational from the
       ingress head and the context state, so a path ran from ``jmd_ingress``
       through ``jmd_sched`` into ``jmd_egress`` and its timing was not
       covered by the budgets of either unit.
     - minor
     - The reservation leaves from registers one cycle after the group start,
       and the next eligibility sample takes off what is in flight.
       ``syn/ports.py`` lists every feedthrough and fails a connection whose
       paths do not start and end at a register or macro.
     - ``test-sched`` checks every reservation one cycle after its take and
       passes. The group take, sample read, QR grant and bank load leave
       from registers too, decided a phase earlier so that reads stay on
       even cycles. ``make synth-jmd_sched`` lists one feedthrough left,
       ``i_ctx_state`` to ``o_rd_valid`` (see "Group issue timing" in
       ``units.rst``), and ``make synth-jmd_egress`` none.
   * - 30
     - The port budgets charged the neighbouring flip-flop's clock to output
       as 65 ps, the liberty figure of DFFHQNx1, but synthesis maps flip-flops
       to DFFHQx4, which shows 100.8 ps at the slow corner. Every input path
       of every unit was timed 36 ps too optimistic.
     - minor
     - The SDC charges 101 ps and names the path report it comes from, and
       ``syn/ports.py`` uses the same figure. Every unit had at least
       +493 ps of setup slack before, so no path can turn negative by 36 ps.
     - ``make synth-jmd_sched``, ``make synth-jmd_egress`` and
       ``make synth-jmd_csr`` ran with the new budget, all with positive
       slack. The unit synthesis and the layouts in ``implementation.rst``
       all use it.
   * - 31
     - A sample page freed while a partial vector of its context held a
       credit could be credited back up to 64 unspent credits, because the
       check took the credit off and did not count it as still held. A
       protocol error that broke the vector then refunded it, and the
       context held 65.
     - minor
     - ``jmd_ingress_rx`` tells the credit unit when a partial vector keeps
       its credit, and the freed-page check counts it. A credit taken in the
       cycle of the free is no longer taken off, because it moves to the
       partial vector.
     - ``test-top-ports_smp_partial`` (both builds) brings a context to 48
       credits with a partial vector open and a page freed, checks at the
       ports that the balance with the partial vector never passes 64, and
       passes. On the RTL before the fix it fails at seeds 1 to 3.
       ``make formal-ingress-rules`` proves the same bound by induction.
   * - 32
     - Unit-to-unit paths through a feedthrough were failed outright, and
       the paths between parts of one unit were checked by no run.
     - minor
     - ``syn/ports.py`` chains a connection through each feedthrough and
       checks the sum against the period. ``make sta-reduced`` times the
       stitched reduced netlist whole, with a wire margin measured on the
       layouts' port paths (``make wire-share``).
     - ``make synth`` runs ``syn/ports.py`` over the units' timing logs.
       ``make sta-reduced`` fails setup on level stage 3 with the
       measured margin (see the README's known issues).
   * - 33
     - A ``CTRL`` write that sets ``QUIESCE`` takes effect in the cycle
       after it is performed, but ``jmd_axi_rd`` stopped taking reads only
       from that cycle on. A read taken in the cycle the write was performed
       reached AR in the cycle of effect.
     - minor
     - ``jmd_csr`` raises ``o_quiesce`` already in the cycle in which the
       write that sets the bit is performed, and ``STATUS.QUIESCED`` is
       gated by the register bit itself, so it still rises with the effect.
     - ``test-top-ctl_quiesce`` and ``test-top-reduced-ctl_quiesce`` set
       ``QUIESCE`` to take effect one cycle before, in and one cycle after
       the cycle of a channel fetch's AR handshake, and pass at seeds 1 to 3.
       ``test-csr`` checks that ``o_quiesce`` rises one cycle before
       ``BVALID``.
   * - 34
     - ``STATUS.QUIESCED`` came from a registered idle flag, so it rose one
       cycle after ``QUIESCE`` took effect with no read outstanding, and
       three cycles after the last beat of the last read, one cycle later
       than the count of outstanding reads in the interface specification.
     - minor
     - ``jmd_axi_rd`` forms ``o_quiesced`` from ``i_quiesce`` and its
       tracker registers without a further register, so a read stops
       holding it low two cycles after its last beat.
     - ``test-top-ctl_quiesce`` and ``test-top-reduced-ctl_quiesce`` sample
       ``STATUS`` in the cycle of effect and around the last beat of a held
       read (0 at L-1, 1 at L+2) and pass at seeds 1 to 3.
       ``make formal-axi-ctx4`` proves ``p_quiesced_idle`` on the new flag.
   * - 35
     - A second ``CTX_CMD`` RESET while RESETTING was ignored and left the
       epoch as it was. Counting it on the one epoch would let 16 such
       writes bring the 4-bit epoch back to the tag of the work still in
       flight, which would then not be discarded.
     - minor
     - ``jmd_ctx`` keeps the epoch that ``CTX_STATE`` shows apart from the
       epoch that tags work. Every RESET increments the first, and the
       second moves only on the RESET that starts a reset. A RESET while
       RESETTING does not restart the reset, and one in its last cycle keeps
       the context RESETTING for one more cycle.
     - ``test-top-ctl_quiesce`` and ``test-top-reduced-ctl_quiesce`` write
       RESET twice while a read of the context is held and check the epoch,
       one LLR abort and one credit clear, and pass at seeds 1 to 3.
       ``test-ctx`` checks the shown epoch after every RESET and the held
       last cycle.
   * - 36
     - ``make sta-reduced`` charged each crossing path with the port wires
       measured on the layouts. The path from the ``rd2`` register of
       ``jmd_lvl_enumerate`` into the ``rd2`` multiples of
       ``jmd_lvl_metric`` had logic only on the receiving side but missed
       setup by 97.6 ps in level stage 3 once charged.
     - minor
     - ``jmd_lvl_metric`` takes ``rd2`` from ``jmd_lvl_cancel``, a cycle
       earlier, into a register at its port and forms the multiples from
       that register, so the crossing carries no logic. ``jmd_lvl_enumerate``
       no longer passes ``rd2`` on. The stage keeps its latency.
     - ``test-lvl`` passes on both builds at every stage it runs, and
       ``jmd_lvl_metric`` asserts that ``rd2`` arrives a cycle ahead of the
       row. ``make sta-reduced`` and the layouts of both parts are given in
       the implementation document.
   * - 37
     - The layout of ``jmd_chst_qh_store`` on 740bb2c missed hold by 3.3 ps
       at WC and 14.4 ps at BC from its write-data ports into the data pins
       of its ``fakeram7_64x256`` macros, whose clock pins sit 40 to 65 ps
       late in the part's clock tree. A second run with a 20 ps hold repair
       margin ran out of buffers.
     - serious
     - ``jmd_chst_qh_store`` registers the write address and data of its
       RAM. A taken write lands in the first cycle without a ``Q^H`` read,
       one to three cycles later, and a new write is taken only in a cycle
       in which the waiting one lands, so ``o_wr_ready`` and the write-back
       time stay as they were. Reads get no bypass. ``done`` must come at
       least three cycles after the last ``Q^H`` write, which the store
       order of ``jmd_sqrd`` gives with ``NUM_LEVELS + 1`` writes to spare.
     - ``test-chst`` keeps ``done`` three cycles clear of a ``Q^H`` write,
       counts writes that wait for a read (553 at seed 1) and passes, with
       assertions on the wait, on a read meeting a waiting write and on the
       distance of ``done``. With ``done`` one to four cycles after the last
       write in any store order, as the testbench had it before, the last
       assertion fires. ``test-sqrd-full`` gives 351 cycles as before.
       ``test-top-smoke``, ``bank_reuse``, ``iso_qr_share``,
       ``iso_short_last``, ``llr_egress_short``, ``drain``,
       ``err_draining``, ``rel_drain``, ``latency`` and ``rate_one_ctx``
       pass at seed 1, and so do the reduced builds of those that have one.
       ``make pnr-jmd_chst_qh_store`` on this change passes at WC but
       misses hold by 13.4 ps at BC from the write register into the macro
       data pins (see the README's known issues).
   * - 38
     - Two descriptor reads in flight at a ``DRAIN``, a good one and behind
       it one with a reserved bit set. When the bad one returned first, the
       drain ended with ``DRAIN_DONE`` as soon as the good one had been
       checked, and the bad one was never checked. In ring order the context
       faulted with ``DESC_ERR``, but only after the drain had sent its
       sample-credit clear and LLR abort. The drain waited for the reads to
       end, not for their descriptors to be retired.
     - serious
     - ``jmd_jobq_ctx`` keeps a registered flag, set while the context is
       DRAINING and a descriptor slot is being read or holds a descriptor
       not yet retired, and ``jmd_jobq`` adds it to the context's busy flag,
       which the drain waits on. A bad descriptor is never retired, so it
       holds the drain until its fault moves the context to FAULTED. The
       assertion ``a_drain_flush_checked`` forbids a drain's flush while
       such a slot remains.
     - ``test-top-rules_drain`` and ``test-top-reduced-rules_drain`` pass at
       seeds 1 to 3, with the fault in both orders and no abort before it in
       ring order.
   * - 39
     - A block of 64 stored vectors whose ``TLAST`` came on a vector dropped
       for lack of credit. The 64th stored vector had already closed a full
       group without ``blk_last``, so the dropped ``TLAST`` found no group
       to close. The next block's groups were counted against the
       descriptor of 64 and the context faulted with ``LEN_ERR``.
     - serious
     - ``jmd_ingress`` writes a group that fills without ``TLAST`` at once
       but holds it until the context's next vector. The next stored vector
       releases it as it is, and a dropped ``TLAST`` rewrites its descriptor
       with ``blk_last`` set. A block whose every vector is dropped shows as
       a head group of length 0 with ``blk_last``, which ``jmd_sched``
       faults with ``LEN_ERR``. The group outputs leave flip-flops.
     - ``test-top-rules_drops`` and ``test-top-reduced-rules_drops`` pass
       at seeds 1 to 3 (no fault after the block of 64 and the block of 20
       behind it, ``STAT_VEC`` 84, ``STAT_BLK`` 2). Credits come back by
       whole pages, so the test resets the context before its next section,
       which needs the whole reserve of 64. ``test-pool`` holds full groups
       and resets a context at an empty block in its model, and passes at
       seeds 1 to 3 with one empty block at seed 1. ``make formal-sva``,
       ``make formal-ingress-rules`` and ``make formal-ingress-chain`` pass.
       The top-level tests of drops, credits, sample ports, protocol errors,
       rates, latency, isolation and resets, 65 targets over both builds
       with the smoke tests, pass at seed 1 with the README's rate and
       latency figures unchanged. ``test-top-rel_len_err`` stopped its
       stream right after a full group and waited for that group to leave,
       which the held group no longer allows, so it now stops one vector
       later. ``test-top-rel_smp_space`` sent vectors without credit as
       blocks of their own, which now fault the context, so its dropped
       vectors no longer carry ``TLAST``. No top-level test has run an
       empty block.
   * - 40
     - The whole-netlist timing of the reduced build charged every path the
       largest port wire of any part (882 ps, one net that reaches hundreds
       of registers in ``jmd_ingress``) and a further crossing, on a
       synthesized netlist in which the gates of a unit split into parts
       carry no part name. 26 searches failed that had +684 to +874 ps
       before the margin, and the worst "crossing" lay inside one
       ``jmd_sqrd_lane``. The check measured no real path.
     - serious
     - ``make sta-reduced`` stitches the routed netlists of the part
       layouts under the reduced top, reads each part's extracted
       parasitics onto its instances and charges only the nets between
       parts with the SDC's 100 ps wire budget. ``jmd_lvl_cancel`` and
       ``jmd_bmrg`` are laid out at every stage, since their ports differ by
       stage.
     - ``make sta-reduced`` on the routed parts. Not yet run on the whole
       reduced build, because the layouts of every part of one tree are not
       yet on one machine (see Implementation).
   * - 41
     - The layout of ``jmd_chst_qh_store`` with a write register on the
       rising edge missed hold by 13.4 ps at BC. Its macros ask 50 ps of
       hold and their clock pins sit about 22 ps behind the flip-flops, and
       hold buffers for hundreds of data bits reached the resizer's limit.
     - serious
     - The write data is copied on the falling edge into the macros, half a
       period away from the macro's edge (512 more flip-flops in the
       reduced build).
     - ``make pnr-jmd_chst_qh_store`` on 915ab42 passes (WC +1000.1 /
       +30.2 ps, BC +1098.5 / +24.2 ps). ``test-chst`` and
       ``test-top-reduced-smoke`` pass.
   * - 42
     - ``jmd_egress_store`` at 30% with its four ``fakeram7_256x256`` in
       two columns at the core's edges ended global routing with an
       overflow of 361. Each macro has 525 pins on its left edge, and both
       columns stood with their pin edges against the core boundary.
     - serious
     - The four macros stand in one row along the bottom of the core,
       unmirrored, each with a channel of about 30 um in front of its pin
       edge (``syn/macros_egress_store.tcl``).
     - ``make pnr-jmd_egress_store`` on 915ab42 passes (no overflow, no
       DRC, WC +970.2 / +42.1 ps, BC +1642.3 / +15.7 ps).
   * - 43
     - In its ring-order case ``rules_drain`` let one sample-credit clear
       and one LLR abort pass before the ``DESC_ERR`` of a bad descriptor
       checked while draining.
     - minor
     - The test checks exactly what the specification states: the fault
       comes without a clear, an abort or ``EVENT.DRAIN_DONE`` from the
       drain.
     - ``test-top-rules_drain`` and ``test-top-reduced-rules_drain`` pass
       at seeds 1 to 3, with no clear and no abort.
   * - 44
     - No top-level test ran a block whose every vector is dropped for
       lack of credit.
     - minor
     - A test of that case: the context faults with ``LEN_ERR`` only after
       the groups ahead of the block have been issued and its channel is
       ready, and the other contexts run on.
     - ``test-top-rules_dropped_block`` and its reduced twin pass at seeds
       1 to 3.
   * - 45
     - With the egress read-out held back in bursts, one context committed
       to 25% among three committed and 13 flooding contexts got 24.98% of
       one 16,384-cycle window in which it was eligible throughout. It
       waited behind one group of each other committed context, a swing of
       25 tokens against the 24 slots of margin that a fill of
       ``(R + 1.5)/256`` gives a window.
     - serious
     - None in the RTL yet. The scheduler follows the specification, so a
       fix changes the committed fill or the order of committed picks, and
       with it the rule for refused ``RATE`` writes.
     - ``test-sched`` with the new burst and random-walk stimuli passes at
       seeds 1 to 3 (worst counted window 25.05%). ``test-sched-shortfall``
       reproduces the case at seed 4 and is a known failure.
       ``test-top-iso_committed_bursty`` passes at seeds 1 to 3 (worst
       window 26.44%).
   * - 46
     - Four contexts at Nr 16, Nt 8 with one-vector blocks, so that every
       block is one QR job, context 0 at ``WEIGHT`` 16 and the others at 1.
       Context 0 completed 28% to 32% of the jobs, and among 15 contexts of
       weight 1 it completed 2 of 23, also below a QR ceiling of 24/256 to
       87/256. A context's next job is fetched only once the engine has read
       its last channel block, so its offer is low at the pick after its own
       grant, and the QR credit tier served credit holders one job per turn
       in round robin. The refill that followed gave the light contexts a
       new quantum every few jobs.
     - serious
     - The QR account serves the credit holder with the largest deficit,
       through the same compare tree as the committed tier, and ties go
       round robin. The slot account keeps round robin, which the bound after
       a ``RATE`` change needs. The QR backlog still drops in the gap after
       a grant, which costs the context no credit once the order is by
       credit.
     - ``test-sched`` runs the case with the job offer low from each grant
       until the engine has started the job and the next block is fetched,
       against 3 and 15 contexts of weight 1 and with QR ceilings of 24, 76
       and 87. It passes at seeds 1 to 3 with 47.2% to 50.0% of the jobs
       without a ceiling and within 0.3 points of each ceiling in engine
       time. At seed 1 the RTL before the fix gave 31.4% and 8.7% of the
       jobs and 9.3%, 9.6% and 9.5% of the engine time.
       ``test-top-qr_weight`` (48.94% of the jobs) and
       ``test-top-qr_ceiling`` pass at seeds 1 to 3 in the full build, and
       ``test-top-reduced-qr_weight`` (50.00%) at seed 1.
   * - AP-1
     - One context with flagged blocks n and n+1 of 16 vectors at Nt 8,
       64QAM. All 48 a priori beats of block n are stored and none of block
       n+1. If the first group of n+1 were checked against the oldest a
       priori block not yet read, which is still n, it would find 48 beats
       and issue, and the read-out would run past the stored beats into
       stale bytes of another context and a page link not yet written.
     - serious
     - Eligibility compares stream positions. ``jmd_apri`` exports a
       wrapping count of stored beats per context, ``jmd_sched`` keeps a
       claim pointer that each pick of a flagged group moves by the group's
       beats, and a group is eligible when the difference covers it.
       ``jmd_sched`` asserts that the claim never passes the stored count.
     - ``test-top-apri_withheld`` (two flagged blocks back to back with the
       second one's a priori LLRs withheld, and a 32-vector block with only
       its first group's LLRs sent, every LLR checked) passes on both
       builds at seeds 1 to 3. The second group does not issue until its
       beats are sent. ``make formal-claim-ctx2`` proves the claim pointer
       unbounded at two contexts.
   * - AP-2
     - The latency rows of ``units.rst`` already add up to 400 cycles, and
       the a priori arithmetic adds to the soft stage a 16-entry sort (10
       compare-exchange stages), a 48-term penalty sum (6 adder levels) and
       two adds, 9 to 12 cycles. Against the rows, group issue to the last
       LLR beat would be 409 to 412 cycles.
     - serious
     - The 400-cycle budget is held against the measured latency, at most
       348 cycles in ``test-top-latency`` before the a priori input, so the
       soft stage may grow by about 30 cycles. The symbol penalties of each
       real level can be formed while the vector is in the level chain, so
       that ``p_i`` is a 16-term sum that overlaps the scaling multiply.
     - ``test-top-apri_latency`` (one flagged context alone) and
       ``test-top-apri_latency_loaded`` (the same with the other contexts
       flagged and backlogged), each at K 16 against 400 cycles, pass at
       seeds 1 to 3 with 350 cycles alone and 350 cycles loaded in the full
       build. ``jmd_soft`` grew by one cycle (a one-cycle compare of every
       pair of list entries instead of a sorting network).
   * - AP-3
     - Every context flagged at Nt 8, 64QAM and full rate sends 0.75 beats
       a cycle, three beats a frame, each of a different context. With one
       register to hold the first beat of a word, each beat would write a
       word of its own, three writes a frame against two even cycles, and
       stored beats would be lost while ``TREADY`` stays high. With a
       register per context alone, a block of 25 beats would leave its last
       beat in the register until the decoder sent the next block, which it
       does only after this block's LLRs have left.
     - serious
     - A 128-bit pairing register per context and only whole words
       written. A held half word counts as stored, and the read-out takes it
       from the register. Words that complete in consecutive cycles wait in
       a write queue of ``NUM_CTX/2 + 1`` words, count as stored and are read
       from the queue.
     - ``test-top-apri_rate16`` (all 16 contexts flagged at full rate,
       beats of three contexts interleaved in every frame) and
       ``test-top-apri_halfword`` (blocks of one and 25 beats) pass on both
       builds at seeds 1 to 3, at 4.000 cycles per vector in the full build
       with beats of three contexts in every frame. ``test-apri`` fills the
       write queue to its depth of 9 in the full build.
   * - AP-4
     - Flagged descriptors A and B are read ahead and ``DRAIN`` is written.
       B is checked but not processed, and its a priori block is already
       stored. After ``ENABLE``, flagged block C of the same length would
       pair with B's a priori LLRs, and every later block would be one
       behind, with no error.
     - serious
     - The completion of a drain empties the context's a priori state as a
       reset does (pages, pairing register, block ends, open block) and
       sends an a priori credit clear. The decoder treats that clear as the
       end of every a priori block it has sent for the context.
     - ``test-top-apri_drain`` (a drain with a stored but unprocessed
       flagged block, ``ENABLE``, then a block of the same length, every
       LLR checked) passes on both builds at seeds 1 to 3, with two
       flagged blocks left unprocessed and their a priori LLRs stored.
   * - AP-5
     - (a) Counted in beats alone, an a priori block for Nt 3, QPSK and 100
       vectors (600 LLRs in 38 beats) could not be told from one for 101
       vectors (606 LLRs, also 38 beats). (b) With only the oldest a priori
       block's end kept, a block stored ahead that ends short would never be
       detected, and the LLRs after it would slide into the wrong vectors.
     - serious
     - ``TKEEP`` on the a priori stream gives the LLRs of a block's last
       beat, and each context queues up to four block ends as LLR counts,
       each checked when its flagged block comes up. A fifth block end
       faults the context with ``APRI_ERR``.
     - ``test-top-apri_length`` (short and long a priori blocks, a partial
       last beat, a fifth block end ahead) passes on both builds at seeds 1
       to 3. No vector issues when the a priori block has already ended
       with the wrong length, and exactly 32 when it ends wrong after two
       groups.
   * - 47
     - Context 0 alone on the QR engine at ``WEIGHT`` 1 with a QR ceiling of
       24, one-vector blocks, jobs of 900 to 1,000 cycles and its next
       channel block fetched 40 to 80 cycles after a job starts. The engine
       has a one-deep job slot, so while a job ran its next one was granted
       into the slot on the uncharged bucket. Both charges arrived later,
       and the second was mostly clipped at the bucket floor of -1,024
       cycles. Over 12 windows of 16,384 cycles the context used 16.29% of
       the engine against a ceiling of 9.38%. The committed
       bucket lost charges in the same way when its tier granted a second
       job.
     - serious
     - The QR account counts each context's jobs granted and not yet
       charged. The ceiling check, and the committed check of the committed
       tier, ask for one token plus 1,023 cycles for each of them, so no
       charge is clipped. A flush clears the count.
     - ``test-sched`` checks every span of a run against the ceiling row
       for one context alone at ceilings of 24 and 76 and beside three
       others at 24, and passes at seeds 1 to 3 with at most 2,859 cycles
       above ``C/256`` against 3,047 allowed. At seed 1 the RTL before the
       fix used 32,029 engine cycles against the 21,479 the row allows
       alone at 24, 72,116 against 61,416 at 76, and 26,902 against 21,480
       beside three others.
   * - 48
     - Context 0 at ``WEIGHT`` 1 lives on a 25% commitment beside 15
       contexts of weight 16, all with one-vector blocks and QR jobs of 900
       to 1,000 cycles, and its ``RATE`` is cleared. The lift to one QR
       cycle of credit put it last in the QR credit order, which serves the
       largest deficit, so it waited for the heavy contexts to spend their
       quanta. When one of its own jobs was running at the write, that job's
       charge took the lifted deficit negative again. The interface promised
       a turn in the next round of the weighted round robin.
     - serious
     - A ``RATE`` change sets a turn flag in the QR account. The flag sits
       above the deficit in the credit order and keeps the deficit at one
       QR cycle or more until the context is granted a job outside the
       committed tier. A flush clears it.
     - ``test-sched`` clears the commitment four times with no job of the
       context in the engine and four times with one running, and checks
       that the next grant comes within 16 cycles of the end of the engine's
       job once the context can start one. It passes at seeds 1 to 3, every
       grant 2 cycles after that end. Run alone at seed 1, the RTL before the
       fix gave no grant within 300,000 cycles in five of the eight rounds
       and the first grant after 155,471 to 223,146 cycles in the others.
   * - 49
     - A context of ``WEIGHT`` 16 beside three of weight 1, all backlogged,
       whose source sends at most 17 vectors ahead of its issue, so that its
       next group closes a few cycles after its last one ends. In that
       frame it had no closed group at the ingress head and did not count as
       backlogged, so the pick refilled every deficit instead of letting the
       others borrow. The light contexts got fresh quanta each time, and the
       heavy context got 25.00% of the slots, as much as each of them.
     - minor
     - ``jmd_sched`` also counts a RUNNING or DRAINING context as backlogged
       in the slot account while its block is open, from its own block
       position. The others borrow in the gap and the heavy context keeps
       its credit. The frame of the gap still goes to another context.
     - ``make measure-slot-gap`` (a probe outside ``make test``) gives the
       heavy context 46.88% to 51.93% with 17 or 18 vectors ahead in both
       builds, against 25.00% to 27.73% before, at seeds 1 to 3.
       ``test-sched`` runs the case in its own model of the source and
       checks that the heavy context gets more slots than each light one,
       which the RTL before the fix failed with 25.00% for all four. It
       passes at seeds 1 to 3 with 47.07% at 17 and 18 vectors ahead.
