Design review
=============

The plan was reviewed before design work against the requirements alone, by
working concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and recomputed budgets. A second
set of cases against the plan came later. Every finding below was checked and
the plan changed as stated. The last column names the test or run that covers
the finding and says whether it has been run.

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
     - No directed test of the 81-vector case with a withholding decoder yet (listed in the README). ``test-top-withhold`` and ``test-pool`` exercise word accounting and pass.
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
     - ``make syn-stage``: one full-build stage meets 400 MHz at the slow corner after synthesis (+516 ps, ideal clock, no layout). The pair latency is 16 cycles. ``test-top-latency`` measures 352 cycles for a 16-vector group at K 16.
   * - 10
     - A context committed to 25% with a small egress reserve got about 19%
       while 15 contexts flooded the shared pool.
     - serious
     - Reserve sizing rule checked at commit, reserves may not sum past the
       pool, default ceiling half the shared pool.
     - Reserve rule checked at commit by ``test-csr``. The committed-rate figure is measured only by ``test-sched`` with behavioural neighbours (worst 16,384-cycle window 24.6%, listed in the README). No top-level test yet.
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
     - ``test-sched`` measures 8:4:2:2 over every 16,384-cycle window: worst 0.39 points with block lengths that are multiples of 16 and 0.95 points with lengths that are not. Not yet measured at the top level.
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
     - A reserve write that would sum past the pool is ignored.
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
     - Page-granular reservation is in the design and ``test-pool`` checks that words used never exceed words reserved. The directed sixteen-context misalignment test is not written yet (listed in the README).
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
