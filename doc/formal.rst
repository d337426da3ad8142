Juvisy-MUD formal verification
==============================

Ten units hold the properties that random simulation is most likely to
miss. The FIFO must lose, duplicate and reorder nothing, the round-robin
arbiter must grant one requester and serve every request in bounded time, and
the page pool shared by ``jmd_ingress`` and ``jmd_egress`` must give each page
to one owner at a time, while those two units and the page chains of the a
priori buffer (``jmd_apri_chain`` in ``jmd_apri``, with a pool of its own)
must free only pages they hold.
The channel-state bank must take only legal transitions and keep its release
flags right, the bitonic merge of ``jmd_bmrg`` must return a sorted list
drawn from its inputs, and the AXI read master must never reuse an ID that is
still outstanding. The a priori check of the scheduler (``jmd_sched_apri``)
must claim every stored a priori beat once, never claim a beat that is not
stored, and pop a block end only with the block's last group. We prove each of
them with SymbiYosys at small parameters,
the page ownership of the three users at 2 contexts and 8 pages (see Page
users and A priori page chains), and check the same properties as concurrent
SVA in a Verilator testbench with random stimulus.

Every proof wraps its unit in a harness module named after its file
(``fifo_props`` in ``dv/formal/fifo_props.sv`` and so on) whose inputs are
free. The harness forces reset in the first cycle and leaves ``i_rst_n`` free
afterwards, so a reset may hit at any point of the traffic. Yosys takes only
immediate assertions, so each property is a single boolean expression, with
small counters and shadow copies in the harness where a property spans
several cycles. The units are read with ``SYNTHESIS`` defined, which leaves
out their own concurrent assertions. Those still run in the Verilator
testbench.

Running
-------

``make formal`` runs every proof task and then the SVA testbench. Outputs go
to ``$(BUILD)/formal``, with one SymbiYosys work folder per task
(``fifo_flops``, ``arb_n4`` and so on), its log, ``summary.txt`` with the
table that the target prints at the end, and ``sva-legal/`` and
``sva-stray/`` for the two Verilator builds. A task passes only when
SymbiYosys returns 0 and its ``status`` file reads PASS, so FAIL, ERROR,
UNKNOWN, TIMEOUT or a missing status stops the build. Each task has a limit of
600 s inside SymbiYosys and 660 s around it, except the two chain tasks of the
page users, which have 1,200 s and 1,260 s. A single task runs as
``make formal-<file>-<task>``, for example ``make formal-pool-pages8``, and
the testbench alone as ``make formal-sva``. ``make formal-chain`` runs just
the two ownership proofs of the page users, which take the longest.

Proofs
------

Every proof below is unbounded. ``abc pdr`` finds its own inductive
invariant. The ``smtbmc`` tasks use k-induction at the depth given, which
also covers every later cycle. No task runs in bounded mode, and a task that
ends undecided fails ``make formal``. The times are wall-clock seconds as
``make formal`` printed them in its summary, from one run with ``JOBS=2`` on
the shared 8-core build machine while other jobs kept its load average
between 15 and 20. The whole target took 683 s there, the two Verilator builds
of the SVA testbench included. The two chain tasks ran side by side at the end
and used 222 s (ingress) and 188 s (egress) of process time. An earlier run of
``make formal-ingress-chain`` at a load average of about 22 stopped at TIMEOUT
after 600 s, which is why the chain tasks have a limit of 1,200 s.
``claim-ctx2`` and ``apri-pages`` were added later and have not run under
``make formal`` yet. Their times are from ``make JOBS=2 formal-claim-ctx2``
with one other SymbiYosys task beside it, and from ``make JOBS=2
formal-apri-pages`` with a Verilator build of the SVA testbench beside it at
a load average of about 10, on the shared machine.

================== ================= ================================ =============== ================== ====== =======
task               unit              sizes                            engine          depth              result seconds
================== ================= ================================ =============== ================== ====== =======
fifo-flops         jmd_fifo          DEPTH 4, WIDTH 8 (flops)         abc pdr         unbounded          proved 19
fifo-ram           jmd_fifo          DEPTH 4, WIDTH 1025 (RAM)        smtbmc bitwuzla unbounded, k = 1   proved 156
arb-n4             jmd_rr_arb        N 4                              abc pdr         unbounded          proved 2
arb-n3             jmd_rr_arb        N 3                              abc pdr         unbounded          proved 1
pool-pages8        jmd_page_pool     8 pages, 4 owners, 1 free port   smtbmc bitwuzla unbounded, k = 1   proved 121
pool-pages4_ports2 jmd_page_pool     4 pages, 2 owners, 2 free ports  smtbmc yices    unbounded, k = 1   proved 24
bank-stores3       jmd_chst_bank     3 stores                         abc pdr         unbounded          proved 1
merge-n2_keep4     jmd_bitonic_merge N 2, KEEP 4, no register         smtbmc yices    unbounded, k = 4   proved 1
merge-n4_keep4     jmd_bitonic_merge N 4, KEEP 4, one register        smtbmc yices    unbounded, k = 4   proved 3
merge-n4_keep8     jmd_bitonic_merge N 4, KEEP 8, two registers       smtbmc yices    unbounded, k = 4   proved 5
merge-n8_keep8     jmd_bitonic_merge N 8, KEEP 8, two registers       smtbmc yices    unbounded, k = 4   proved 3
merge-n8_keep16    jmd_bitonic_merge N 8, KEEP 16, one register       smtbmc yices    unbounded, k = 4   proved 10
merge-n16_keep16   jmd_bitonic_merge N 16, KEEP 16, two registers     smtbmc yices    unbounded, k = 4   proved 53
axi-ctx4           jmd_axi_rd        reduced build (4 contexts), 8    smtbmc bitwuzla unbounded, k = 1   proved 19
                                     trackers, 2-bit tag
ingress-rules      jmd_ingress       reduced build (4 contexts, 32    smtbmc yices    unbounded, k = 1   proved 5
                                     pages)
egress-rules       jmd_egress        reduced build (4 contexts, 64    smtbmc bitwuzla unbounded, k = 1   proved 10
                                     pages), packer cut
ingress-chain      jmd_ingress       2 contexts, 8 pages (4 shared),  smtbmc bitwuzla unbounded, k = 1   proved 413
                                     receiver and credit unit cut
egress-chain       jmd_egress        2 contexts, 8 pages, packer cut  smtbmc bitwuzla unbounded, k = 1   proved 344
claim-ctx2         jmd_sched_apri    2 contexts, 48 beats a context,  smtbmc yices    unbounded, k = 6   proved 112
                                     8-bit count
apri-pages         jmd_apri_chain    2 contexts, 8 pages of 4 words,  smtbmc bitwuzla unbounded, k = 1   proved 109
                                     4-byte beats
================== ================= ================================ =============== ================== ====== =======

WIDTH 1025 is the narrowest word that makes a 4-deep ``jmd_fifo`` use its RAM
and output buffer. The merges cover every size that ``jmd_bmrg`` builds. In
the full build (K_MAX 16) the tree merges 8 into 16 and then 16 into 16, and
the pair and final merges are 16 into 16. The reduced build (K_MAX 8) merges
8 into 8 throughout. The register positions of ``merge-n8_keep16`` and
``merge-n16_keep16`` are those of the full build's tree.

A merge cell compares keys and nothing else, so the network moves a list of
unique keys exactly as it moves the list of their ranks. The larger merges
therefore use keys just wide enough for 2N different values (4 bits for
N 8 and 5 bits for N 16), which makes the inputs every permutation of the
ranks, and one or two bits of payload that show whole records move together.
The smaller merges use 5-bit keys and 2 bits of payload.

Properties
----------

The names are those of the immediate assertions in ``dv/formal/*_props.sv``.
The concurrent forms in ``dv/formal/*_sva.sv`` carry the same names with an
``a_`` prefix. The two credit bounds of ``jmd_ingress`` (``p_unspent_reserve``
and ``p_credit_reserve``) have no concurrent form (see SVA in Verilator).

==================== ================= ==================================================================
property             unit              meaning
==================== ================= ==================================================================
p_count              jmd_fifo          ``o_count`` equals pushes minus pops since reset
p_full               jmd_fifo          ``o_push_ready`` is low exactly when DEPTH words are held
p_empty              jmd_fifo (flops)  ``o_pop_valid`` is high exactly when a word is held
p_valid_held         jmd_fifo (RAM)    ``o_pop_valid`` is high only while a word is held
p_valid_latency      jmd_fifo (RAM)    a held word reaches the output within three cycles of its push
p_first_word         jmd_fifo          a marked word is at the head, unchanged, once all words ahead left
p_second_word        jmd_fifo          the same for a second word marked later while the first is queued
p_onehot             jmd_rr_arb        at most one grant
p_subset             jmd_rr_arb        only requesters are granted
p_work_conserving    jmd_rr_arb        some request is granted whenever there is one
p_index              jmd_rr_arb        ``o_grant_idx`` names the granted requester
p_passed             jmd_rr_arb        a held request is passed over by at most N-1 advances
p_waited             jmd_rr_arb        with ``i_advance`` high, a held request is granted within N cycles
p_candidate_free     jmd_page_pool     the offered page is not held, so no page is handed out twice
p_candidate_lowest   jmd_page_pool     the offered page is the lowest free one
p_none_lost          jmd_page_pool     a page is offered whenever one is free
p_free_count         jmd_page_pool     ``o_free_count`` equals the pages not held plus the stray frees
p_free_map           jmd_page_pool     the free map equals the shadow map after every alloc, free and flush
p_page_owner         jmd_page_pool     every held page records the owner that took it
p_owner_count        jmd_page_pool     each owner's count equals its pages less the stray frees charged to it
p_reissued           jmd_page_pool     a free of the page taken in the same cycle leaves it in the free map
p_from_free          jmd_chst_bank     FREE goes only to LOADING
p_from_loading       jmd_chst_bank     LOADING goes only to READY, or to FREE on a flush
p_from_ready         jmd_chst_bank     READY goes only to DRAINING, or to FREE on a flush
p_from_draining      jmd_chst_bank     DRAINING never goes to READY
p_ready_after_done   jmd_chst_bank     READY is entered only from LOADING with ``i_done``
p_ready_cleared      jmd_chst_bank     every release flag is clear on entering READY
p_free_released      jmd_chst_bank     every release flag is set in FREE
p_free_after_release jmd_chst_bank     DRAINING goes to FREE only once every store is released
p_release_set        jmd_chst_bank     a flag is set only by its ``i_release`` or a flush
p_release_cleared    jmd_chst_bank     flags are cleared only by ``i_done`` in LOADING
p_writable_loading   jmd_chst_bank     a store is writable only in LOADING
p_no_overwrite       jmd_chst_bank     no store is writable and readable at once
p_info_load          jmd_chst_bank     a taken load stores its sequence number, length and mode
p_info_held          jmd_chst_bank     those fields hold until the next taken load
p_sorted             jmd_bitonic_merge keys rise strictly along the output list
p_from_inputs        jmd_bitonic_merge every output record is one of the input records
p_smallest_kept      jmd_bitonic_merge every input record with a key up to the last output key is kept
p_id_unique          jmd_axi_rd        an accepted ARID is not open on the interconnect
p_address_granted    jmd_axi_rd        every accepted address belongs to a granted request, in order
p_queue_bound        jmd_axi_rd        at most two granted requests wait for ``ARREADY``
p_grant_onehot       jmd_axi_rd        at most one grant per cycle
p_grant_requested    jmd_axi_rd        only requesting contexts are granted
p_quiesce_no_grant   jmd_axi_rd        nothing is granted under QUIESCE
p_quiesced_idle      jmd_axi_rd        ``o_quiesced`` means no read is waiting or open
p_limit              jmd_axi_rd        a context is granted only below the limit of the same cycle
p_reads_busy         jmd_axi_rd        ``o_ctx_reads`` is high while the context has a read outstanding
p_beat_once          jmd_axi_rd        every beat from the interconnect leaves two cycles later
p_beat_only          jmd_axi_rd        no other beat leaves
p_beat_request       jmd_axi_rd        each beat carries the context, tag and beat index of its request
p_free_not_flushed   jmd_ingress,      no free names the context whose pages the pool flushes in that cycle
                     jmd_egress,
                     jmd_apri_chain
p_flush_no_alloc     jmd_ingress,      no page is taken for the context the pool flushes in that cycle
                     jmd_egress,
                     jmd_apri_chain
p_free_held          jmd_ingress,      every free names a page the unit holds (chain tasks). For
                     jmd_egress,       ``jmd_apri_chain`` it also includes the check of ``p_free_owner``
                     jmd_apri_chain
p_free_owner         jmd_ingress,      that page was taken by the context that frees it (chain tasks)
                     jmd_egress
p_free_not_taken     jmd_ingress,      no free names the page taken in the same cycle (chain tasks)
                     jmd_egress,
                     jmd_apri_chain
p_alloc_not_held     jmd_ingress,      a page taken is not held already (chain tasks)
                     jmd_egress,
                     jmd_apri_chain
p_page_reachable     jmd_ingress,      every held page lies in its context's chain between the reader and
                     jmd_egress        the newest page, or its free is on its way, or (ingress) the
                                       context waits for its pool flush (chain tasks)
p_drained            jmd_ingress       a context whose stored vectors were all read holds at most one page,
                                       unless a free is on its way or its pool flush waits (chain task)
p_unspent_reserve    jmd_ingress       a context's unspent sample credit never exceeds the reserve of 64
                                       (rules task)
p_credit_reserve     jmd_ingress       nor does it with the credit of the context's partial vector added,
                                       which a protocol error could still give back (rules task)
p_claim              jmd_sched_apri    the claim pointer equals the block's start plus the beats of its full
                                       groups taken, and a block's last group moves it to the start plus
                                       ``ceil(N / 16)``
p_within_stored      jmd_sched_apri    the stored count less the claim pointer, modulo the count's width, is
                                       at most the beats a context can hold, so the claim never passes the
                                       stored beats
p_take_stored        jmd_sched_apri    every take of a flagged group finds its beats stored and not claimed
p_last_end           jmd_sched_apri    a flagged block's last group is taken only with the block end present
                                       and equal to ``N``
p_pop_present        jmd_sched_apri    no pop of an empty block-end queue
p_pop_last           jmd_sched_apri    a pop comes exactly with the take of a flagged block's last group, for
                                       its context
==================== ================= ==================================================================

In the FIFO harness any push can be marked, and a later one too while the
first is still queued. Each marked word records how many words are ahead of
it, so a lost, repeated or reordered word shows up as the wrong data at the
head. For the merge, ``p_sorted`` and ``p_from_inputs`` with unique keys make
the output a subset of the inputs with no record twice, and
``p_smallest_kept`` makes it the KEEP smallest. With KEEP = 2N this is a
sorted permutation.

The RAM build of the FIFO and the AXI master need help to close by
induction. Their harnesses add ``h_*`` invariants. For the FIFO they place
each marked word in the output buffer, in the RAM read register or in the RAM
and tie the pointers and counts together. For the AXI master they put every
busy tracker in exactly one place (address queue, open on the interconnect,
or last beat in the read register) and tie the tracker fields and the
per-context counts to the harness. These invariants are proved along with the
properties but are not repeated as SVA, since the units' own assertions cover
the counts in simulation.

Page users
----------

The harnesses of ``jmd_ingress`` and ``jmd_egress`` share one shadow module,
``page_shadow``, with the page and context counts as parameters. It keeps a
map of the pages each unit holds, taken from the unit's own pool requests,
which the harness passes in: a bit per page, set by an allocation and cleared
by a free or by the pool flush of the page's owner, and the owner that took
it. A free of a clear bit, of another
context's page or of the same page twice fails ``p_free_held`` or
``p_free_owner``. Each held page also records its place in its context's
chain, counted from the page the context took when its chain was last empty,
and the harness keeps the page at every place of every chain, so that no two
pages share a place. With these the harness says which pages lie between the
reader and the newest page without walking the links, and
``p_page_reachable`` states that no page leaks. A page may be held only while
the unit can still free it, by reading past it or by the pool flush of its
context.

For example, an ingress context that has stored 40 vectors holds three pages,
for vectors 0 to 15, 16 to 31 and 32 to 39, at places 0, 1 and 2. When
vector 15 is read, the reader follows the link of the first page to the
second, and the first page enters the three-cycle free delay line. The chain
now runs from the second page to the third, and the first page stays held only
until its free reaches the pool.

The chain invariants (``h_*``) tie the pointers, the links, the ingress free
delay line, the egress pick register and beat buffer, and the pool's free map,
owners and counts to the shadow. For the egress they also keep the metadata
of each context's head word equal to the metadata RAM, because a half-sent
word whose metadata changed between its two picks would leave without the
beat that releases it.

Each unit has two tasks. The rules task proves ``p_free_not_flushed`` and
``p_flush_no_alloc`` with the few invariants they need (no store, read or free
of an ingress context that waits for its pool flush, and the egress beats in
flight per context), at the reduced build's sizes, and finishes in seconds.
The ingress rules task also proves the credit bound of the sample credit
unit. A freed page is credited back only while the unspent credit stays within
the reserve, and a first beat that took a credit can still have it refunded,
so ``p_credit_reserve`` counts that credit with the unspent one. Two more
invariants close its induction: ``h_held_partial`` (only a partial vector
holds a credit) and ``h_idle_credit`` (between its flush and its next enable a
context has no credit, no shared page and no stored vector, on its way or
being freed).
The chain task proves every property of the table. In the ingress chain task
the receiver and the credit unit are cut, and the fact that the rules task
proves about them (no stored vector of a context that waits for its pool
flush) is assumed instead. In the egress tasks the packer and the LLR data
from the word RAM are cut, so words arrive for any context with any metadata.

The chain tasks run at 2 contexts and 8 pages. The two units have no
parameters of their own and take every size from ``jmd_pkg``, so the chain
task reads a copy of the package in which ``dv/formal/chain_sizes.sed`` has
changed four lines of the reduced build: ``NUM_CTX`` 2, ``SMP_WORDS`` 128
(8 sample pages), ``SMP_RSV_PAGES`` 2 and ``EGR_WORDS`` 128 (8 egress pages).
The task stops with an error unless all four lines changed. Pages keep their
16 words. With the sample reserve of 4 pages of the specification, 2 contexts
would take all 8 pages, so the copy sets 2 reserve pages and leaves 4 shared.
The credit unit is the only user of that value, and it is cut from the
ingress chain task. The egress reserves and ceilings are inputs of the unit,
so the egress proof covers every split of the 8 pages into reserve and shared
pages. These sizes are far below those of both builds (4 contexts with 32 and
64 pages in the reduced build), and we have no proof at those sizes.

Both chain tasks map the small memories of the unit and the harness (links,
owners, places, the egress metadata RAM) to flops, which is how the
simulators see them too, and close by k-induction of depth 1 with bitwuzla.
With the memories left as SMT arrays the egress induction fails at once on
``h_head_meta``, with a trace whose metadata memory does not match the state
that the step assumed. We have not found out why. The flop form passes.

The egress chain needed one invariant more than the harness had,
``h_slots``: the read and write slots stay within their page, and a reader
never passes its writer. Without it the induction started from a reader
ahead of its writer in the same page, with a word count that had wrapped
around.

At these sizes the chain tasks have 66 (ingress) and 86 (egress) assertions.
An earlier form of the same tasks at the reduced build's sizes, with 192 and
337 assertions and without ``h_slots``, stopped at TIMEOUT after 3,600 s
under ``make formal-chain``.

A priori claim pointer
----------------------

``jmd_sched_apri`` runs under a harness that plays both of its neighbours.
For ``jmd_apri`` it keeps each context's stored count, which rises by at most
one beat a cycle and only while the context holds fewer beats than its
reserve and the shared pages allow (48 at the proof sizes). Beats leave that
store only once the harness's own claim has passed them, so the read-out never
frees a beat that was not claimed. The head of the block-end queue is a
register that stays put until it is popped or flushed. A new head can appear
with any length ``E`` whose ``ceil(E / 16)`` beats are stored, counted from
the end of the last block popped. A wrong or merged length is therefore
allowed, as after a dropped beat or a lost end.

For ``jmd_sched`` the harness runs the four-cycle frame. Blocks are loaded
into a free bank with any length of up to 255 vectors and any vector size up
to ``LLR_PER_VEC``, and the bank is ready at the earliest in the next cycle.
The safe pick is sampled at phase 1 and excludes the context that took at
phase 0, the speculative pick is that context with ``o_spec_ok`` at phase 3,
and a start comes only at phase 3 while the context runs. Every group other
than a block's last is a full group of 16 vectors and stays within the
block. The harness keeps its own claim pointer from these takes and compares
it with the unit's.

The unit takes its sizes from ``jmd_pkg``, so the task reads a copy of the
reduced build's package in which ``dv/formal/claim_sizes.sed`` changed seven
lines: 2 contexts, ``BLK_LEN_W`` 8, pages of 4 words with 2 reserve pages
(8 pages, 48 beats a context), ``APR_CNT_W`` 8 and ``APR_LLRS_W`` 14. Beats
keep their 16 LLRs, because the unit counts a full group as ``Nt x 2 x b``
beats. The task stops with an error unless all seven lines changed. With an
8-bit count and blocks of up to 383 beats, the stored count and the claim
pointer wrap within a block, as the 16-bit count does in both builds.

The ``h_*`` invariants tie the unit's take register, claimed beats, remaining
beats and block lengths to the harness, bound the beats between the released
and the stored count, and keep every shown block end within the beats stored.
The ``cover`` task of ``claim.sby`` reaches a pop after a group of more than
one beat, a last group that waits for its beats with its end present, and an
``APRI_ERR`` fault, within 40 steps.

A priori page chains
--------------------

``jmd_apri`` keeps the a priori beats of each context in a chain of pages
taken from a pool of its own, which ``jmd_apri_chain`` manages. The writer of
a context takes a new page when a beat finds its page full, and links the
old page to it. The reader keeps a byte position that every vector read moves
on, rounded up to the next beat at the end of a block. Once the reader has
passed the last byte of a page, the page goes through a four-cycle free delay
line, because the read-out may still read it. A reader that reaches the end
of the writer's full page ends the chain and waits there, and the next beat
starts a new chain on a fresh page.

The harness ``apri_props`` uses the same ``page_shadow`` as the page users
and keeps, for each context, the bytes stored and not yet passed by the
reader. A beat adds its bytes (4 at the proof sizes), and a read subtracts
the bytes it moves the reader by, rounding included. The properties are the
five pool rules of the page users, with the owner check folded into
``p_free_held``. That no page leaks is shown by the invariant ``h_reachable``
rather than a property of its own: every held page whose free is not on its
way lies in its context's chain between the reader and the writer, or waits
for the pool flush of its context. For example, a context that has stored 10
beats holds two pages, a full one of 8 beats and one with 2. When its
reader passes byte 32, the first page enters the delay line and stays held,
marked as in flight, until its free reaches the pool four cycles later.

The unit takes its sizes from ``jmd_pkg``, so the task reads a copy of the
reduced build's package in which ``dv/formal/apri_sizes.sed`` changed five
lines: 2 contexts, ``LLR_DATA_W`` 32 (4-byte beats), pages of 4 words,
``APR_WORDS`` 32 (8 pages) and 2 reserve pages. The task stops with an error
unless all five lines changed. The memories are mapped to flops, and the
proof closes by k-induction of depth 1 with bitwuzla. Its 18 ``h_*``
invariants tie the reader and writer positions, the unread bytes, the links,
the free delay line, the waiting pool flushes and the pool's free map, count,
owners and per-owner counts to the shadow. At these sizes the task has 65
assertions. The ``cover`` task of ``apri.sby`` (``make
formal-apri-cover``) reaches a read to the writer's end in 9 steps, a read
into the next page and the flush of a context with two pages in 10, a free
in the cycle another context takes a page in 13, and a free with half the
pool held in 19, in 24 s.

Assumptions
-----------

The FIFO, the arbiter and the bank take any input sequence. The bank proof
includes commands that ``jmd_chst`` never sends, such as a done while READY.
The other harnesses constrain their inputs as follows.

================= ===================================================================================
unit              assumption
================= ===================================================================================
jmd_page_pool     a page is allocated only while ``o_alloc_valid`` is high
jmd_page_pool     a flush and an allocation never name the same owner in one cycle
jmd_page_pool     owners are below OWNERS
jmd_bitonic_merge both input lists ascend and all 2N keys are different
jmd_axi_rd        read data comes only on an ID whose address was accepted and whose last beat is
                  still to come
jmd_ingress       reads come at most every four cycles, each of a vector stored and not yet read since
                  the context's last flush (``jmd_sched`` reads only vectors of groups it has taken)
jmd_ingress       a context is enabled only while its ``o_ctx_busy`` is low and not in the cycle of its
                  flush (``jmd_ctx`` enables only from DISABLED, entered once the busy flags fell)
jmd_ingress       a context is enabled again only after its flush (``jmd_ctx`` leaves DISABLED only by
                  ENABLE and comes back to it only through a flush)
jmd_egress        reservations come at most every four cycles, for at least one word and at most
                  ``o_words_avail``
jmd_egress        the packer writes a word only where the writer of its context has an allocated slot
                  (a group's pages are taken at its reservation, long before its words arrive)
jmd_ingress,      a page is taken only while the pool offers one (chain tasks and apri-pages only)
jmd_egress,
jmd_apri_chain
jmd_ingress       the receiver sends no stored vector of a context that waits for its pool flush
                  (chain task only, proved by the rules task)
jmd_apri_chain    reads come at most every four cycles, each of 1 to ``LLR_PER_VEC`` bytes, and a read
                  with its rounding stays within the bytes stored and not yet read (``jmd_sched``
                  issues a vector only once its bytes are stored)
jmd_apri_chain    no beat or read names a context in the cycle of its flush, and a context stores
                  nothing while its pool flush waits (its credits are taken by the flush)
jmd_sched_apri    a context is flushed only while it does not run, and runs again a frame after its
                  flush at the earliest (``jmd_ctx`` enables only from DISABLED)
jmd_sched_apri    a bank is loaded only while free, groups other than a block's last are full and stay
                  within the block, and a start follows the safe or speculative pick of its frame
                  (``jmd_chst`` and ``jmd_sched``)
jmd_sched_apri    the stored count rises by at most one beat a cycle, up to the beats a context can
                  hold, and every block end shown is covered by the stored beats (``jmd_apri``)
================= ===================================================================================

The first rows are the rules the units' users keep, as the interface
specification, the pool's and the merge's own comments and assertions state
them. The rules tasks prove that ``jmd_ingress`` and ``jmd_egress`` keep the
second pool rule. The two rows limited to the chain tasks are not rules of
any user but facts of the units themselves, which those tasks assume. That
a page is taken only while one is offered is not proved. It rests on the
credit and space accounting of the three units, which their own assertions
(``a_alloc_ready``,
``a_pool_covers_shared`` and ``a_pool_covers_entitlement``) check only in
simulation. That the ingress receiver is quiet for a context that waits for
its pool flush is proved by the rules task, but at the reduced build's sizes
and not at those of the chain task. In the AXI proof
every request field, the limits, QUIESCE, the flushes, ``ARREADY`` and the
order and interleaving of read data are free.

The pool's frees are not constrained. Its users must free only pages they
hold, must not free a page in the cycle its owner is flushed, and must not
name one page on two ports at once, and the pool's own ``a_free_held`` and
``a_free_not_flushed`` check the first two in the ingress and egress tests.
The rules tasks prove the second for both users, and the chain tasks prove
the first at 2 contexts and 8 pages (see Page users). The pool proof itself does not
rely on them. Instead it says what the pool does when they are broken, which
is what a designer needs to judge the damage of such a bug. We call a free
stray when its page is not held, is returned by the flush of the same cycle or
was already named by a lower port. A stray free leaves the free map and the
candidate as they were, so no page is handed out twice, but it adds one to
``o_free_count`` and takes one from the count of the page's recorded owner
(unless that owner is being flushed). A later flush of that owner adds its
count to the free count, which takes the owner's stray frees back out. The one
exception is a free of the very page being allocated in that cycle. That page
stays in the free map while its taker holds it, so it will be handed out a
second time (``p_reissued``). The other properties are not checked after such
a free until the next reset.

For example, if ``jmd_egress`` freed page 3 twice, the pool would report one
page more free than it has until the owner is flushed. If the second free
came in the very cycle that page 3 was allocated again, two contexts would
end up writing the same page.

The AXI master compares a context's outstanding reads with the limit in force
in the same cycle, so ``p_limit`` holds in the cycle in which a lower limit
arrives as well.

SVA in Verilator
----------------

``tb_formal_sva`` runs every unit at the proof sizes for 40,000 cycles with
the concurrent checkers attached and a random reset about once every 1,000
cycles. The testbench uses the full build's package, so the AXI master there
has 16 contexts. A failing assertion stops the run. The FIFOs see fill, drain
and balanced phases with random marks, the arbiters hold their requests until
granted, the pools get random legal allocations, frees and flushes, the merge
gets fresh sorted lists every cycle, and the AXI master faces a random
interconnect that returns interleaved bursts in any order. Because the bank's
own assertions describe how ``jmd_chst`` drives it, the testbench sends it
only such commands. The run ends with a count of the situations the checks
need (marked words popped, full FIFOs, longest arbiter waits, flushes of held
pages, bank transitions, merge checks, requests at the AXI limit, quiesced
cycles and interleaved bursts) and fails if any count is zero.

The page users run at the full build's sizes too (16 contexts, 128 ingress and
64 egress pages), with the unit's own assertions attached. The ingress gets
sample beats in pairs with rare protocol errors, contexts that are enabled,
reset and flushed as ``jmd_ctx`` does it, takes of head groups and reads of
taken vectors. The egress gets reservations of one-group blocks, the group's
vectors a dozen cycles later, random LLR credits and backpressure, and context
resets that move the epoch on and end in a flush. Their counts are page frees,
reads into the next page, flushes of held pages and drained contexts holding
their open page (ingress), and page frees, flushes of a live chain and
half-sent words (egress). Each bench also instantiates its proof harness on a
copy of the unit driven by the same stimulus, so the harness's immediate
assertions, the ``h_*`` chain invariants included, run on the same traffic.
Both benches build the chain form of the harness (``CHAIN`` set), so what
only the ingress rules task checks does not run here. These are the credit
bounds ``p_unspent_reserve`` and ``p_credit_reserve`` and the invariants
``h_held_partial`` and ``h_idle_credit``. In simulation the unit's own
``a_unspent_range`` covers the first bound, and the top-level harness checks
the second at the ports (``ports_smp_partial``).

The a priori check runs at the full build's sizes (16 contexts, 16-bit
count) against a random environment that follows the harness's rules.
Contexts stop at random or on their own fault and are flushed a few cycles
later, the decoder sends the length of each context's next flagged block and
now and then a wrong one, and the beat rate of each context changes from time
to time. Its counts are pops, speculative takes of flagged groups, last or
full groups that wait for their beats, and ``APRI_ERR`` faults. The bench
also runs the unit's own ``a_claim_within_stored``, ``a_pop_present`` and
``a_take_within_stored``.

The a priori page chains also run at the full build's sizes (16 contexts,
128 pages of 16 words, 16-byte beats), with the unit's own assertions, and
with the proof harness and its ``h_*`` invariants on a copy of the unit. Each
beat goes to a context that is below its limit of unread bytes (1 to 20
pages, drawn anew now and then), does not wait for its pool flush, and has
room in its page or finds one in the pool. Reads of 1 to 96 bytes come at
most every four cycles, and about one in eight is rounded up to the next
beat. The store and read rates change every thousand cycles or so, and now
and then a context fills its page and pauses, so that its reader catches up
with the writer. Because the pool takes 4,096 beats to fill, this bench draws
its own reset about once every 20,000 cycles, and flushes each context about
as often. Its counts are frees in a cycle in which another context takes a
page, reads into the next page, reads to the writer's end, flushes of a
context with two pages or more, frees with half the pool held, and cycles
with the pool empty.

The testbench is built twice. The second build (``sva-stray``) sets ``STRAY``,
so that each pool port also frees a random page now and then, held or not,
and about once in 2,000 cycles the page being allocated. The pool's own
assertions reject such frees, so this build defines ``SYNTHESIS``, which
leaves out the own assertions of every unit. It also counts the stray frees
and the frees of a page being taken, and fails if either stays zero.

Fault probes
------------

To show that the checks can fail, we planted one-line faults in copies of the
units and ran the affected proofs and the SVA testbench on each copy. Where
the proof stopped at UNKNOWN because an induction helper broke first, a
bounded run without the helpers confirmed a reachable failure of a property.
The SVA testbench ran twice, once as in ``make formal`` and once with the
units' own assertions left out, so that each catch can be credited to the
checkers here. The table names the first failure of each run.

=========================== =========================================== ====================================================================== ========================== =======================
fault                       change                                      proof                                                                  SVA run                    SVA, own assertions out
=========================== =========================================== ====================================================================== ========================== =======================
FIFO read pointer stuck     flops ``rd_ptr_r`` kept on a pop            fifo-flops FAIL p_first_word, step 3                                   a_id_unique (AXI bench)    a_id_unique (AXI bench)
FIFO count ignores pops     ``count_nxt`` without ``- pop``             fifo-flops FAIL p_count, step 3, fifo-ram bounded FAIL p_count, step 5 a_count                    a_count
buffer read pointer stuck   ``buffer_rd_r`` kept on a pop               fifo-ram bounded FAIL p_first_word, step 5                             a_first_word               a_first_word
prefetch overruns buffer    ``<`` to ``<=`` in the fetch condition      fifo-ram bounded FAIL p_first_word, step 6                             a_buffer_range (own)       a_first_word
output valid late           ``o_pop_valid`` needs two buffered words    fifo-ram bounded FAIL p_valid_latency, step 4                          a_valid_latency            a_valid_latency
arbiter mask keeps grant    mask update without the granted bit         arb-n4 FAIL p_waited, step 6, arb-n3 step 5                            a_passed                   a_passed
arbiter grants all          ``o_grant = candidates``                    arb-n4 FAIL p_index, step 1                                            a_onehot                   a_onehot
flush frees other owners    ``==`` to ``!=`` in ``flush_mask``          pool-pages8 bounded FAIL p_candidate_free, step 3                      a_free_not_flushed (own)   a_free_map
owner count kept on free    ``- freed`` left out                        pool-pages8 bounded FAIL p_owner_count, step 2                         a_owner_count              a_owner_count
stale candidate             candidate from ``free_r``, not ``free_nxt`` pool-pages8 bounded FAIL p_candidate_free, step 2                      a_candidate_free (own)     a_candidate_free
done keeps flags            ``released_nxt = released_r`` on done       bank-stores3 FAIL p_ready_cleared, step 3                              a_ready_cleared            a_ready_cleared
bank freed early            ``&released_nxt`` to ``|released_nxt``      bank-stores3 FAIL p_free_after_release, step 5                         a_free_released            a_free_released
READY without done          ``i_done || &released_r``                   bank-stores3 FAIL p_ready_after_done, step 3                           a_ready_after_done         a_ready_after_done
merge pairs not flipped     ``i_b[N-1-i]`` to ``i_b[i]``                merge-n2_keep4 FAIL p_sorted, step 0, merge-n4_keep8 step 2            a_sorted                   a_sorted
merge keeps larger          ``>`` to ``<`` in the KEEP = N layer        merge-n4_keep4 FAIL p_smallest_kept, step 1                            a_smallest_kept            a_smallest_kept
busy tracker picked         ``!trk_busy_r[t]`` to ``trk_busy_r[t]``     axi-ctx4 bounded FAIL p_id_unique, step 4                              a_grant_tracker_free (own) a_id_unique
limit off by one            ``<`` to ``<=`` in ``below_limit_r``        axi-ctx4 bounded FAIL p_limit, step 2                                  a_limit (own)              a_limit
tag of the wrong tracker    ``trk_tag_r[trk_free_idx]`` on a beat       axi-ctx4 bounded FAIL p_beat_request, step 6                           a_beat_request             a_beat_request
completion to wrong context ``arb_grant_idx`` in place of ``r_ctx``     axi-ctx4 bounded FAIL p_reads_busy, step 6                             a_reads_busy               a_reads_busy
ingress free on a flush     last stage without ``!i_ctx_flush``         ingress-rules UNKNOWN, induction fails p_free_not_flushed              not run                    not run
egress flush too early      ``out_idle`` left out of ``finish_ready``   egress-rules UNKNOWN, induction fails p_free_not_flushed               not run                    not run
partial credit ignored      free check of the RTL before the fix        ingress-rules UNKNOWN, induction fails p_credit_reserve, bounded FAIL  not run                    not run
                                                                        at chain sizes p_credit_reserve step 69, p_unspent_reserve step 70
=========================== =========================================== ====================================================================== ========================== =======================

The claim pointer faults were run once each in bounded mode (24 steps) on a
copy of ``jmd_sched_apri`` with the harness of ``claim-ctx2``. The SVA
testbench was not run on them.

====================== ============================================== =================================================
fault                  change                                         bounded run
====================== ============================================== =================================================
claim one beat too far ``+ 1`` in the claim pointer update            FAIL p_claim and p_within_stored, step 10
last group without end ``i_apr_end_valid`` left out of ``last_ok``    FAIL p_last_end, step 9
full group one short   ``have + 1 >= i_llrs`` in ``full_ok``          FAIL p_take_stored, step 9
====================== ============================================== =================================================

The stale candidate fault of the pool was also run once against the a
priori page bench, on a copy of the SVA testbench that keeps only that bench.
With the units' own assertions and the proof harness left out, the run
stopped at ``a_alloc_not_held`` of ``apri_sva`` at the sixth clock edge. With both
in, the harness's ``h_candidate`` stopped it one edge earlier. Two faults of
``jmd_apri_chain`` were run the same way, with both left out. A free that
ignores the flush of its context stopped at ``a_free_not_flushed`` with seeds
14 and 29 and at ``a_free_held`` with seeds 21, 24 and 51, and the other 55
of seeds 1 to 60 passed, because a flush rarely meets a free on its way. A
free of the writer's page in place of the reader's stopped at ``a_free_held``
with seed 1. We have not seen ``a_free_not_taken`` or ``a_flush_no_alloc``
fail, and the proof was not run on any of these faults.

Apart from the two page-user rows, every proof that stopped at UNKNOWN is
marked as bounded in the table, with the property that the bounded run found
violated. The FIFO read pointer fault first shows up in the AXI bench, whose
address queue is a ``jmd_fifo``. Run past that first failure, the FIFO bench
fails ``a_first_word`` and ``a_second_word`` as well. ``(own)`` marks an
assertion of the unit itself. The three pool proofs were run again after the
pool harness stopped assuming that only held pages are freed, with the results
shown. The SVA columns of those rows come from the earlier harness and were
not run again.

The two page-user faults stopped at UNKNOWN with the induction failing on the
planted property. No bounded run was made, because a page is freed only after
its sixteen words were written and read, far deeper than the ten steps that a
bounded run of the ingress reached in a minute. The SVA benches were not run
on them.

The partial credit row is the ingress RTL as it was before the freed-page
check counted the credit of a partial vector. It subtracted the credit taken
in the cycle instead, so a page freed while a partial vector held a credit
could bring the unspent credit to the full reserve, and the refund of the
broken vector then took it one past. The induction of ``ingress-rules`` fails
``p_credit_reserve`` from a state that cannot be reached (49 unspent and no
shared page). For a trace from reset we ran ``abc bmc3`` with the memories
mapped to flops. At the chain sizes (reserve of 32) it fails
``p_credit_reserve`` at step 69 in 24 s. In that trace a context holding a
shared page and 17 credits takes a credit in the cycle its page is freed, and
is credited back to 32 with the partial vector still open. With ``p_credit_reserve`` left out
it fails ``p_unspent_reserve`` at step 70 in 25 s, when a second beat of
another context breaks the vector and its credit is refunded (33). At the
reduced build's sizes the same trace needs three page frees, about 230 steps,
and the bounded runs we tried did not get there (see Known limits). The
top-level test ``ports_smp_partial`` drives that trace at both builds' sizes.

Known limits
------------

* ``jmd_page_pool`` with two free ports is proved at 4 pages and 2 owners. At
  8 pages and 4 owners the same proof did not finish within 280 s. Both users
  build the pool with one free port, which is proved at 8 pages.
* For ``jmd_ingress`` and ``jmd_egress`` the pool rules on flushes are
  proved at the reduced build's sizes. That they free only pages they hold,
  never twice, and leak none is proved at 2 contexts and 8 pages only, with
  the memories mapped to flops (see Page users). At the sizes of both builds
  it is checked in simulation only. The chain tasks also assume that the pool
  has a page whenever one is taken, which is not proved. The pool proof shows
  what a stray free would do (see Assumptions).
* The sample credit bound of ``jmd_ingress`` is proved at the reduced build's
  sizes only (4 contexts), not at the full build's 16. It rests on the
  assumption that a context is enabled again only after its flush, which
  follows from the state machine of ``jmd_ctx`` but is not proved here. The
  bounded runs on the RTL before the fix reached the 33-credit trace at the
  chain sizes, but not the 65-credit trace at the reduced build's sizes,
  which needs about 230 steps. There ``abc bmc3`` finished steps 0 to 68 in
  13 s and was still on step 69 after 4 minutes. Runs that started at step
  200, with the harness as it is or limited to context 0, had not finished
  that step after 10 and 37 minutes, nor had one limited to context 0 that
  started at step 236 after 35 minutes. That trace is therefore shown by
  ``ports_smp_partial`` only.
* The drop and error marking of the AXI master (``o_beat_drop``,
  ``o_beat_error``) and its 4 KB rule are not among the properties.
* The claim pointer is proved at 2 contexts with an 8-bit count and blocks
  of up to 255 vectors only, and the page ownership of ``jmd_apri_chain`` at
  2 contexts and 8 pages of 4 words only. At the full build's sizes both are
  checked in simulation only.
* ``jmd_bmrg`` is covered through its merge network only. Its tree, frame
  schedule and path gather are not proved.
