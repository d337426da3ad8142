Juvisy-MUD architecture
=======================

Juvisy-MUD is one clock domain at 400 MHz with one synchronous active-low
reset. A received vector enters as samples, is rotated by the conjugate
transpose of its block's ``Q``, searched level by level with ``K`` survivors,
turned into max-log LLRs and packed onto the output stream. Every vector
occupies the datapath for exactly one frame of four cycles, whatever its mode,
so the datapath is a fixed-latency, in-order pipeline that takes one vector
per frame and can never stall. Channel preprocessing (the MMSE sorted QR) runs
beside it once per coherence block and writes its results into per-context,
double-buffered channel state that the pipeline reads by (context, bank).

.. code-block:: text

    samples -> jmd_ingress ==sample SRAM==> jmd_rot -> [jmd_lvl -> jmd_bmrg] x NUM_LEVELS -> jmd_soft -> jmd_egress -> LLRs
    credits <-'     ^                          ^               ^                                 ^             ^  <- credits
                    |                          |               |                                 |             |
    AXI4 <-> jmd_jobq -> jmd_sqrd -> jmd_chst (Q^H, R rows, soft parameters, bank states) -------'             |
                    |                                                                                          |
             jmd_sched (group issue, QR grant, egress reservation) --------------------------------------------'
             jmd_ctx (context states, reset, statistics)      jmd_csr <-> AXI4-Lite, interrupt

Units
-----

=========== ==============================================================================
unit        job
=========== ==============================================================================
jmd_csr     AXI4-Lite registers, shadow configuration and commit, events and interrupt
jmd_jobq    descriptor rings, configuration binding, channel buffers, AXI4 read master
jmd_ingress sample stream, 128 KB sample SRAM in pages, credits, group formation and read-out
jmd_apri    a priori stream, 64 KB a priori SRAM in pages, credits, block ends, read-out and delay
jmd_sqrd    MMSE sorted QR on 16 complex multipliers and a pipelined reciprocal square root
jmd_chst    per (context, bank) Q^H, R rows, soft parameters and bank states
jmd_rot     z = Q^H y on 32 complex multipliers per cycle, real-valued split
jmd_lvl     one tree level: interference cancellation, Schnorr-Euchner children, metrics
jmd_bmrg    bitonic merge of the parents' child lists down to the K best
jmd_soft    max-log LLRs, clamp, scaling, de-permutation, Gray mapping
jmd_sched   group eligibility and issue, shares, QR grants, egress reservation
jmd_egress  per-context LLR buffers, beat packing, downstream credits, output arbitration
jmd_ctx     context states, drain and reset of one context, statistics
=========== ==============================================================================

``jmd_top`` instantiates the units, with the level chain as a generate loop of
``NUM_LEVELS`` stages (``jmd_level`` pairs one ``jmd_lvl`` with one
``jmd_bmrg``). RAMs sit behind ``jmd_ram_sp`` and ``jmd_ram_1r1w``. When
``JMD_ASAP7`` is defined, they map arrays over 4,096 bits to ASAP7 macros,
fakeram7 for the one-port RAMs and fakeregfile for those with a read and a
write port.

Block lifecycle
---------------

Software writes a descriptor into the context's ring and advances the
producer index. ``jmd_jobq`` reads up to two descriptors ahead, binds the
configuration in force to each one, and fetches the channel block of the
oldest one into that context's channel buffer straight away. Because the
channel arrives long before the QR can start, the QR engine never waits for
memory. ``jmd_sched`` grants the QR engine to a context with a buffered job
whose target bank is FREE or DRAINING, in share order. ``jmd_sqrd`` reads the
buffer, computes the sorted QR and writes ``Q^H``, the real rows of ``R`` and
the soft parameters into the bank.

Block ``n`` of a context uses bank ``n mod 2``. A bank moves FREE, LOADING,
READY, DRAINING and back to FREE, or from DRAINING straight to LOADING. The
scheduler only issues a group from a READY bank whose block sequence number
matches the group's block, so a short block between two long ones can never
be detected with its neighbour's channel. When the block's last group has
issued the bank is DRAINING, and each reader (rotation, every level stage,
soft output) releases its own store when the block's last vector passes it.
The next QR's write into a store waits only for that store's release, so the
QR overlaps the old block's drain. A ``Q^H`` write passes a register in
``jmd_chst`` and reaches the RAM one to three cycles after it is taken, in a
cycle without a ``Q^H`` read. ``jmd_sqrd`` writes ``Q^H`` first and the row
and soft stores after it, so every write has landed when ``done`` makes the
bank READY.

Samples arrive as two 256-bit beats per vector. ``jmd_ingress`` stores one
word per vector in pages of 16 words chained per context, closes a group every
16 vectors and at the block end, and returns credits to the channelizer as
pages are freed. A group is eligible when its samples are buffered, its bank
is READY and the egress can take its words, so once issued it can never stall.
Each issued vector carries a tag (context, bank, epoch, sequence, group and
block flags, mode) through the pipeline.

Detection pipeline
------------------

``jmd_rot`` reads the two halves of ``Q^H`` on two cycles of the frame and
forms ``z`` on 32 complex multipliers. Level stage ``s`` handles real row
``NUM_LEVELS - 1 - s``, so the last stage always handles row 0 and the stages
above row ``2 Nt - 1`` pass the vector through. Each stage receives its
parents over the four cycles of the frame, cancels the interference of the
levels above with shift-and-add products, finds the nearest PAM point by
threshold compares and enumerates the children in Schnorr-Euchner order, so
each parent's list is already sorted. ``jmd_lvl`` does this in three parts,
``jmd_lvl_cancel``, ``jmd_lvl_enumerate`` and ``jmd_lvl_metric``, which meet
at pipeline registers. ``jmd_bmrg`` merges the lists with bitonic merges into
the ``K`` best under the key (metric, parent rank, child rank), which makes
ties deterministic. ``jmd_soft`` takes the final list and
finds each bit's counter-hypothesis with a priority encoder.

A priori input
--------------

For iterative detection and decoding, software submits a block again with
the A PRIORI flag set in its descriptor, the channelizer replays its samples
and the decoder sends the block's a priori LLRs on a stream of their own. The
block then runs like any other, through a new QR and the unchanged pipeline.

.. code-block:: text

    a priori LLRs -> jmd_apri ==a priori SRAM==> gearbox -> delay RAM -> jmd_soft
    credits      <-'    ^   ^                       ^
                        |   '-- stored beats, block ends --> jmd_sched
                        '------------------------------------ per-vector read

``jmd_apri`` keeps each context's beats as one stream in pages of 32 beats,
with a reserve of six pages per context and shared pages up to a ceiling,
and credits them back to the decoder as the sample credits are. A group of a
flagged block is eligible only once its a priori LLRs are stored, a fourth
condition beside samples, channel state and egress space. ``jmd_sched``
checks it against stream positions (the wrapping count of stored beats less
its own claim pointer), so a decoder that withholds a priori LLRs holds back
only its own context. When a vector of a flagged block issues, ``jmd_apri``
cuts its LLRs (up to 48 bytes) from the stream, frees each page as its last
byte is read, and parks the record in a delay RAM slot until the vector
reaches ``jmd_soft`` a fixed number of cycles later. The pages are therefore
held only until issue, and six of them let one context run at full rate on
its own while its decoder returns credits within about 130 cycles.

The search does not use the a priori LLRs. ``jmd_soft`` adds to each list
entry's scaled distance the a priori penalty of its bits, re-sorts the list
by that sum and takes the decision and the counter-hypotheses from the new
order, as a list sphere detector does. The level stages, the merge and their
invariants stay as they were, at the cost of one 16-entry sort per vector. A
candidate favoured only by the a priori LLRs cannot enter the list, which
shows as more clamped LLRs when the a priori LLRs are strong. A block
without the flag gets a priori LLRs of 0 and exactly the LLRs it had before.

Contexts and isolation
----------------------

Each context has its own ring, configuration, sample reserve, egress reserve
and credits, and a context reset drains and discards only its own work. An
epoch that increments at reset tags every QR job and every vector, so stale
work is discarded wherever it is found. A fault (AXI error, bad descriptor,
ring index error, block length mismatch, a priori length error) stops only
its context.

Contexts share the pipeline slots, the QR engine and the AXI read master.
``jmd_sched`` keeps one share account for slots and one for QR cycles, each
with a committed rate, a ceiling and a weighted deficit per context, so a
context committed to 25% keeps a quarter of the slots in every 16,384-cycle
window however hard the others push. The read master limits each context to
``AXI_LIMIT`` outstanding reads, so one context cannot hold every tracker.

Memories
--------

=============== ================================ =========================
memory          size (full build)                macros
=============== ================================ =========================
sample SRAM     2048 x 512 bits                  16 one-port 256 x 256
egress SRAM     1024 x 256 bits                  4 one-port 256 x 256
Q^H store       64 x 2048 bits                   8 one-port 64 x 256
channel buffers 16 x 33 x 128 bits               wrapper mapping
a priori SRAM   2048 x 256 bits                  8 one-port 256 x 256
a priori delay  128 x 384 bits                   wrapper mapping
=============== ================================ =========================

Budgets
-------

=============================== =============================================
quantity                        budget
=============================== =============================================
pipeline throughput             one vector per 4-cycle frame, every stage
throughput, all flagged         one vector per frame with every context flagged
                                and a priori LLRs sent at full rate
QR, 16 x 8 with write-back      384 cycles or fewer
group issue to last LLR, K 16   400 cycles or fewer, with or without a priori
                                LLRs, alone and with the other contexts busy
level stage                     18 cycles from first parent in to first survivor out
logic per cycle                 one 16 x 16 multiply or one 32-bit add
a priori accuracy               extrinsic mutual information of the bit-exact
                                model within 0.02 bit of the double-precision
                                model's, at a priori information 0, 0.5 and
                                0.9 (16 feeds, 8 streams, 64QAM, K 16, at the
                                SNR of symbol error rate 1e-2)
=============================== =============================================

The latency rows of ``units.rst`` already add up to 400 cycles, so the
growth of the soft stage for the a priori arithmetic is held against the
measured latency instead. ``test-top-latency`` measures at most 348 cycles
before the a priori input. The soft stage may grow by about 30 cycles, which
still leaves room for one more cycle in each of the 16 level stages.

A few products are wider than 16 x 16: the QR lanes multiply 18 by 20 bits,
jmd_lvl_enumerate forms ``b^2`` and ``b rd`` from 18-bit operands, and
jmd_soft splits the distance by scale product into two 11 x 25 partial
products. Each still has a stage to itself, and ``make synth`` times them at
the slow corner.
