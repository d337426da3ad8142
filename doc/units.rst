Juvisy-MUD unit interfaces
==========================

This document fixes the ports between units. ``jmd_top`` connects them by
name, so a unit's port list here is its port list in RTL. Types and widths
come from ``jmd_pkg``. Every unit has ``i_clk`` and ``i_rst_n``, which are not
repeated below. A per-context array is indexed by context, and ``[N]`` means
an unpacked array of ``N``.

Frames
------

The datapath moves one vector per frame of four cycles. A frame link carries a
one-cycle ``valid`` on its first cycle (beat 0) together with the tag and any
per-vector data, and survivors over beats 0 to 3, ``K_PER_CYCLE`` per beat in
list order (beat 0 holds the best). Frames may follow back to back. A unit
accepts a frame in any cycle, but never sees two within four cycles. No
datapath unit can stall, and each has a fixed latency given in its section.

``jmd_sched`` issues at most one vector per frame. Everything downstream runs
at fixed latency from that issue.

Channel-state stores
--------------------

``jmd_chst`` keeps one store per reader: the ``Q^H`` store read by
``jmd_rot``, one ``R`` row store for each level stage, and the soft-output
store read by ``jmd_soft``. Each store has one entry per (context, bank). A
reader presents a read with ``ctx``, ``bank`` and ``last``, and gets the data
in the next cycle. ``last`` marks the read for the block's last vector, after
which that store of the bank is released. A store is read at most once per
frame (``Q^H`` twice). Reads always win. A write from ``jmd_sqrd`` is held
(``i_wr_ready`` low) while a read uses the store, or while the target store of
a DRAINING or LOADING bank has not been released by the old block. A taken
write enters a row store or the soft store in the same cycle, and the ``Q^H``
store one to three cycles later (see jmd_chst).

Store identifiers for writes: 0 is ``Q^H``, ``1 + s`` is the row store of
level stage ``s``, ``NUM_LEVELS + 1`` is the soft store.

``Q^H`` entry layout: the entry of a (context, bank) is two halves of
``NT_MAX x NR_MAX / 2`` complex entries (32 bits, I low). Half ``h`` holds
rows ``k`` from ``h NT_MAX/2`` to ``(h+1) NT_MAX/2 - 1``, and element (k, i)
is at bit ``32((k - h NT_MAX/2) NR_MAX + i)``. Rows ``k >= Nt`` and columns
``i >= Nr`` are zero.

Row store of stage ``s`` (real row ``r = NUM_LEVELS - 1 - s``), type
``r_row_t``: ``u[j]`` for ``j`` from 0 to ``NUM_LEVELS-1`` (``R_W`` bits
signed, zero for ``j <= r`` and for ``j >= 2 Nt``), ``rd`` (``r_r``, ``R_W``
bits unsigned) and ``rd2`` (``r_r`` squared, ``R2_W`` bits). A row above
``2Nt - 1`` is all zero and the stage passes its vector through.

Soft store, type ``soft_par_t``: ``perm[k]`` (user of sorted stream ``k``,
``NT_W`` bits each), ``scale_m`` (``SCALE_M_W``), ``scale_s``
(``SCALE_S_W``) and ``clamp``.

Bank states
-----------

A bank goes FREE, LOADING, READY, DRAINING and back to FREE, or DRAINING
straight to LOADING. ``jmd_sched`` sends ``load`` when it grants the QR job
(FREE or DRAINING to LOADING) and ``drain`` when the block's last group has
issued (READY to DRAINING). ``jmd_sqrd`` sends ``done`` after its last write
(LOADING to READY), and at least three cycles after its last ``Q^H`` write.
The bank is FREE when DRAINING and every store has been released. The per-bank
``bank_info_t`` also holds the block sequence number and length and the mode
bound to the block.

jmd_sched
---------

.. code-block:: systemverilog

   // ingress: head group per context, take, and per-vector read
   input  logic [NUM_CTX-1:0] i_grp_valid,
   input  grp_desc_t          i_grp_desc [NUM_CTX],
   output logic               o_grp_take,
   output logic [CTX_W-1:0]   o_grp_take_ctx,
   output logic               o_rd_valid,        // one per frame, at phase 0
   output vec_tag_t           o_rd_tag,
   // channel state
   input  bank_info_t         i_bank_info [NUM_CTX][2],
   output logic               o_bank_load,
   output logic [CTX_W-1:0]   o_bank_load_ctx,
   output logic               o_bank_load_bank,
   output logic [SEQ_W-1:0]   o_bank_load_seq,
   output logic [BLK_LEN_W-1:0] o_bank_load_len,
   output mode_t              o_bank_load_mode,
   output logic               o_bank_drain,
   output logic [CTX_W-1:0]   o_bank_drain_ctx,
   output logic               o_bank_drain_bank,
   // job queue and QR engine
   input  logic [NUM_CTX-1:0] i_job_valid,       // descriptor read and channel buffered
   input  qr_job_t            i_job [NUM_CTX],
   input  logic [BLK_LEN_W-1:0] i_job_len [NUM_CTX],
   input  logic               i_qr_ready,        // jmd_sqrd can take a job
   output logic               o_qr_grant,
   output logic [CTX_W-1:0]   o_qr_grant_ctx,
   input  logic               i_qr_done,
   input  logic [CTX_W-1:0]   i_qr_done_ctx,
   input  logic [9:0]         i_qr_done_cycles,
   // egress space
   input  logic [5:0]         i_egr_words_avail [NUM_CTX],  // saturates at 63
   output logic               o_egr_rsv,
   output logic [CTX_W-1:0]   o_egr_rsv_ctx,
   output logic [4:0]         o_egr_rsv_words,
   // contexts and shares
   input  ctx_state_e         i_ctx_state [NUM_CTX],
   input  logic [EPOCH_W-1:0] i_ctx_epoch [NUM_CTX],
   input  logic [NUM_CTX-1:0] i_ctx_flush,       // clear the context's scheduler state
   input  logic [4:0]         i_weight [NUM_CTX],
   input  logic [7:0]         i_rate [NUM_CTX],
   input  logic [7:0]         i_ceil [NUM_CTX],
   output logic               o_len_fault,
   output logic [CTX_W-1:0]   o_len_fault_ctx,
   output logic [NUM_CTX-1:0] o_ctx_busy,        // a group of the context is being issued
   // a priori LLRs
   input  logic [APR_CNT_W-1:0]  i_apr_stored [NUM_CTX],   // wrapping count of stored beats
   input  logic [NUM_CTX-1:0]    i_apr_end_valid,          // head of the block-end queue
   input  logic [APR_LLRS_W-1:0] i_apr_end_llrs [NUM_CTX],
   output logic                  o_apr_pop,                // with the take of a block's last group
   output logic [CTX_W-1:0]      o_apr_pop_ctx,
   output logic                  o_apr_fault,              // APRI_ERR, length mismatch
   output logic [CTX_W-1:0]      o_apr_fault_ctx

A group is eligible when the context is RUNNING or DRAINING, its head group is
valid, the bank of its block (``seq`` mod 2) is READY with a matching
sequence number, the egress can take the group's words and, for a flagged
block, its a priori LLRs are stored (see `A priori check`_). The flag is
``bank_info_t.mode.apri`` and goes into ``o_rd_tag.apri`` of every vector of
the block. The scheduler
counts issued blocks per context to know ``seq``. It checks the block length
against ``bank_info_t.len`` and raises ``o_len_fault`` instead of issuing
past it. A QR job is granted when ``i_qr_ready`` is high, no grant was made in
the last three cycles, the context is RUNNING, ``i_job_valid`` is set and the
job's bank is FREE or DRAINING. The grant leaves in the next cycle from
registers, together with ``o_bank_load`` and the job's bank, sequence number,
length and mode.

jmd_ingress
-----------

.. code-block:: systemverilog

   input  logic                  i_smp_tvalid,
   output logic                  o_smp_tready,
   input  logic [SMP_DATA_W-1:0] i_smp_tdata,
   input  logic [CTX_W-1:0]      i_smp_tdest,
   input  logic [1:0]            i_smp_tuser,
   input  logic                  i_smp_tlast,
   output logic                  o_scr_valid,
   output logic [CTX_W-1:0]      o_scr_ctx,
   output logic [CREDIT_W-1:0]   o_scr_count,
   output logic                  o_scr_clear,
   output logic [NUM_CTX-1:0]    o_grp_valid,
   output grp_desc_t             o_grp_desc [NUM_CTX],
   input  logic                  i_grp_take,
   input  logic [CTX_W-1:0]      i_grp_take_ctx,
   input  logic                  i_rd_valid,
   input  vec_tag_t              i_rd_tag,
   output logic                  o_vec_valid,      // frame to jmd_rot
   output vec_tag_t              o_vec_tag,
   output logic [SMP_WORD_W-1:0] o_vec_data,
   input  ctx_state_e            i_ctx_state [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_ctx_enable,     // pulse: grant the reserve
   input  logic [NUM_CTX-1:0]    i_ctx_flush,      // pulse: free everything, send a clear
   output logic [NUM_CTX-1:0]    o_ctx_busy,       // flush in progress
   input  logic [7:0]            i_smp_ceil [NUM_CTX],
   output logic                  o_stat_drop,
   output logic                  o_stat_proto,
   output logic [CTX_W-1:0]      o_stat_ctx

``o_grp_valid[c]`` may fall for up to three cycles after a take of context
``c``. The read latency from ``i_rd_valid`` to ``o_vec_valid`` is 4 cycles.
``o_stat_drop`` and ``o_stat_proto`` are pulses that share ``o_stat_ctx`` and
are never both set.

Each context's stored vectors form one stream over a chain of 16-word pages
taken from a shared free map. A closed group leaves its descriptor in a side
memory at the word of its first vector, and the head descriptor of each
context is fetched into ``o_grp_desc`` after every take. The sample RAM and
the side memory are written on even cycles and read on odd cycles, so a read
waits at most one cycle and the data is held at the RAM output until the fourth
cycle. ``jmd_sched`` must space reads at least four cycles apart and read only
vectors of groups it has taken. The three-cycle refill after a take holds when
takes are at least two cycles apart.

The following rules complete the ones in the interface specification.

* A page freed after read-out is credited back to its context as long as the
  unspent credit stays within the reserve of 64, counting the credit of a
  partial vector that a protocol error could still give back. Otherwise it goes back to the
  shared pool, so a context never holds more than 64 unspent credits and
  shared pages return as soon as its channelizer stops spending them.
* Shared pages are granted to a context only between its enable and its
  flush. A context with no shared page never holds more than its reserve.
* A vector dropped for lack of credit or state counts one drop and nothing
  else, and its ``TUSER[0]`` is not checked. Its ``TLAST`` still ends the
  block. A group that fills without ``TLAST`` is written at once but not
  counted as closed, because a dropped ``TLAST`` may yet end the block there.
  The context's next stored vector releases it as it is, and a dropped
  ``TLAST`` rewrites its descriptor with ``blk_last`` set, just as it closes
  a partly filled group. A dropped ``TLAST`` with no group open marks a block
  without stored vectors, which shows as a head group of length 0 with
  ``blk_last`` set once the groups ahead of it have been taken. ``jmd_sched``
  never takes it and faults the context with ``LEN_ERR``.
* A first beat that waits for its second beat when its context is flushed
  loses its credit, and the vector counts as a drop when it completes.
* ``o_ctx_busy[c]`` is high from the cycle after the flush until the credit
  clear has been sent and the context's pages are back in the pool.

jmd_apri
--------

.. code-block:: systemverilog

   input  logic                    i_apr_tvalid,
   output logic                    o_apr_tready,
   input  logic [LLR_DATA_W-1:0]   i_apr_tdata,
   input  logic [LLR_PER_BEAT-1:0] i_apr_tkeep,
   input  logic [CTX_W-1:0]        i_apr_tdest,
   input  logic                    i_apr_tlast,
   output logic                    o_acr_valid,
   output logic [CTX_W-1:0]        o_acr_ctx,
   output logic [CREDIT_W-1:0]     o_acr_count,
   output logic                    o_acr_clear,
   // scheduler
   output logic [APR_CNT_W-1:0]    o_stored [NUM_CTX],  // beats stored, wrapping
   output logic [NUM_CTX-1:0]      o_end_valid,         // head of the block-end queue
   output logic [APR_LLRS_W-1:0]   o_end_llrs [NUM_CTX],
   input  logic                    i_pop,
   input  logic [CTX_W-1:0]        i_pop_ctx,
   input  logic                    i_rd_valid,          // = sched o_rd_valid
   input  vec_tag_t                i_rd_tag,
   // soft output
   output logic                    o_soft_valid,        // with jmd_soft i_valid
   output logic [LLR_PER_VEC-1:0][LLR_W-1:0] o_soft_llr,
   // contexts
   input  ctx_state_e              i_ctx_state [NUM_CTX],
   input  logic [NUM_CTX-1:0]      i_ctx_enable,        // pulse: grant the reserve
   input  logic [NUM_CTX-1:0]      i_ctx_flush,         // pulse: free everything, send a clear
   output logic [NUM_CTX-1:0]      o_ctx_busy,          // flush in progress
   input  logic [7:0]              i_apr_ceil [NUM_CTX],
   output logic [7:0]              o_free_pages,        // shared pages no context holds
   output logic                    o_fault,             // fifth block end
   output logic [CTX_W-1:0]        o_fault_ctx,
   output logic                    o_stat_drop,
   output logic [CTX_W-1:0]        o_stat_ctx

``jmd_apri`` stores the a priori LLRs and hands each issued vector its share
of them, in step with ``jmd_soft``. It faces ``jmd_ctx`` and ``jmd_csr`` as
``jmd_ingress`` does, with the state, enable, flush, ceiling and busy ports
of the same meaning, and its own drops on ``o_stat_drop``.

Each context's stored beats form one stream in beat order over a chain of
16-word pages (32 beats) from a shared free map of ``APR_PAGES`` pages. The
first beat of a word is its low 128 bits. A block's beats start on a fresh
beat, not a fresh word, so a word can hold the last beat of one block and the
first of the next. The a priori RAM (``APR_WORDS`` x 256 bits, one-port
256 x 256 macros behind ``jmd_ram_sp``) is written on even cycles and read
on odd cycles, and only whole words of one context are written, because the
macros have no write mask. A 128-bit pairing register per context holds the
first beat of a word until the second comes. Words of several contexts can
complete in consecutive cycles, for example when sixteen contexts send their
first beats before their second ones, so completed words wait in a write
queue for their even cycle. Since every word takes two beats and at most one
beat arrives a cycle, the queue never holds more than ``NUM_CTX/2 + 1``
words.

``o_stored[c]`` counts every stored beat of context ``c``, modulo 2^16,
including a beat held in the pairing register and the beats of a word that
waits in the write queue. The read-out takes such beats from the register or
the queue, since the scheduler may claim them at once. The count includes a
beat from the second cycle after it is accepted at the latest. A stored
``TLAST`` beat pushes ``16 (B - 1) + k`` on the context's queue of
``APR_ENDS`` block ends (``B`` beats since the previous stored ``TLAST``,
``k`` the ones of its ``TKEEP``, 16 for none). A push that finds the queue full
after that cycle's pop raises ``o_fault`` for the context instead.
``o_end_valid`` and ``o_end_llrs`` show the head of the queue from registers
and show the next end from the cycle after ``i_pop``. A pop of an empty queue
is a design error and is asserted against.

For every ``i_rd_valid`` whose tag has ``apri`` set, the read-out cuts the
vector's ``Nt x 2 x b`` bytes from the context's stream at its read position
and advances the position by that many. On a vector with ``blk_last`` it then
rounds the position up to the next beat. A full group is a whole number of
words, so a group starts at byte 0 or 16 of a word, and by keeping the word it
read last the byte gearbox needs at most two new words for a vector, which
the two odd cycles of a frame carry. A page is freed once its last byte has
been read, and its credits are sent as the interface specification gives.
The record (``APR_REC_W`` bits, zero above the vector's LLRs and all zero for
a vector without ``apri``) is written into a delay RAM of ``APR_SLOTS`` slots
indexed by the frame count, and read out so that ``o_soft_valid`` and
``o_soft_llr`` leave exactly ``APR_SOFT_DELAY`` cycles after the
``i_rd_valid`` of the vector. ``APR_SOFT_DELAY`` equals the latency from
``jmd_sched``'s ``o_rd_valid`` to ``jmd_soft``'s ``i_valid``, so the record
meets its vector. The 128 slots cover 512 cycles, well over that latency.

A beat is stored when its context is RUNNING or DRAINING with an a priori
credit. Otherwise it raises ``o_stat_drop``, one pulse per beat. A flush
frees the context's pages, empties its pairing register and block-end queue,
drops its words that still wait in the write queue, sets ``o_stored`` to 0
and sends ``o_acr_clear``. A beat of the context accepted in the flush cycle
is dropped and counted. ``o_ctx_busy[c]`` is high from the cycle after the
flush until the clear has been sent and the pages are back in the pool. The
credit rules are those of ``jmd_ingress`` with 32 beats a page and a reserve
of ``APR_RSV_PAGES`` pages (192 credits), and the shared pages are granted
only between a context's enable and its flush. ``o_free_pages`` is the number
of shared pages that no context holds, ``APR_SHARED_PAGES`` when none is held.

Inside the unit
~~~~~~~~~~~~~~~

``jmd_apri`` holds the a priori RAM, a single ``jmd_ram_sp`` instance
(``u_ram``, eight ``fakeram7_256x256`` macros in the full build and two in the
reduced one), and connects its parts around it. The RAM stays one plain
instance so that the layout can place each macro with a channel of its own.

===================== ===================================================================
part                  contents
===================== ===================================================================
``jmd_apri_rx``       port register, store or drop, stored-beat counts, block-end queues
``jmd_apri_credit``   unspent credits, shared pages, credit messages and clears
``jmd_apri_chain``    page pool, links, writer and reader of each context, page frees
``jmd_apri_write``    pairing registers, write queue, word lookup for the read-out
``jmd_apri_read``     read plan, word reads, byte gearbox with its kept word
``jmd_apri_delay``    delay RAM (``jmd_ram_1r1w``) with a flag per slot
===================== ===================================================================

A beat is stored or dropped, and its credit taken, in the cycle it is
accepted. It goes to the chain and the pairing register in the next cycle,
unless its context is flushed then. ``o_stat_drop`` follows the acceptance of
a dropped beat by one cycle, and ``o_fault`` that of the faulting ``TLAST``
beat by two. The write queue has ``NUM_CTX/2 + 1`` entries in flops. A word of
a flushed context or of a freed page stays in the queue but is never written,
and leaves in any cycle, while a live word waits for an even cycle.

The read-out of a vector issued in cycle t follows this timeline. ``R1`` is
the first odd cycle from t + 2 on, so it is t + 2 or t + 3.

============== ===================================================================
cycle          step
============== ===================================================================
t + 1          the reader moves on, the vector's first word and the two after it
               are planned
R1             the kept word is checked, the first word read or looked up
R1 + 2         the second word read or looked up
R1 + 3         the gearbox cuts the record
R1 + 4         the record is written into the slot of cycle t
t + 5          a page that the reader left at t + 1 is freed
============== ===================================================================

A vector that starts late in a word can span three words, for example one of
42 bytes from byte 30. The gearbox then takes the first one from its kept
word, which the previous vector of the same group left there. This holds
because a group's vectors issue in consecutive frames, with no flagged vector
of another context between them, and a group starts at byte 0 or 16 of a word,
which ``jmd_sched`` guarantees. A kept word that came from a pairing register
serves only for bytes of its low beat. The flush of a context drops its kept
word.

The delay is the parameter ``SOFT_DELAY`` (default ``APR_SOFT_DELAY``). The
unit takes any value from 10 to 480 and stops elaboration outside that range,
because the record is written up to seven cycles after the issue and a slot
comes back after 512 cycles. A slot is picked by the issue cycle divided by
four, so the unit needs no phase from ``jmd_sched``. We keep a flag and the
cycle within the frame for each slot, and read the slot one cycle before its
output.

jmd_jobq
--------

.. code-block:: systemverilog

   // AXI4 read master (see interface.rst)
   output logic                  o_m_arvalid, ... i_m_rlast,
   // ring and configuration from jmd_csr
   input  logic [AXI_AW-1:0]     i_ring_base [NUM_CTX],
   input  logic [3:0]            i_ring_size [NUM_CTX],
   input  logic [15:0]           i_ring_prod [NUM_CTX],
   output logic [15:0]           o_ring_cons [NUM_CTX],
   input  logic [3:0]            i_axi_limit [NUM_CTX],
   input  logic                  i_quiesce,
   output logic                  o_quiesced,
   input  mode_t                 i_cfg_active [NUM_CTX],
   input  mode_t                 i_cfg_pending [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_cfg_pending_valid,
   input  logic [15:0]           i_cfg_pending_idx [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_cfg_apply,      // pulse: pending now in force
   // jobs
   output logic [NUM_CTX-1:0]    o_job_valid,
   output qr_job_t               o_job [NUM_CTX],
   output logic [BLK_LEN_W-1:0]  o_job_len [NUM_CTX],
   input  logic                  i_qr_grant,
   input  logic [CTX_W-1:0]      i_qr_grant_ctx,
   output logic                  o_job_start,      // to jmd_sqrd, the cycle after the grant
   output qr_job_t               o_job_start_job,
   // channel buffer read by jmd_sqrd, two cycles of latency
   input  logic                  i_hbuf_rd,
   input  logic [CTX_W-1:0]      i_hbuf_rd_ctx,
   input  logic [5:0]            i_hbuf_rd_beat,
   output logic [AXI_DW-1:0]     o_hbuf_rd_data,
   input  logic                  i_hbuf_free,      // jmd_sqrd has read the whole buffer
   input  logic [CTX_W-1:0]      i_hbuf_free_ctx,
   // contexts
   input  ctx_state_e            i_ctx_state [NUM_CTX],
   input  logic [EPOCH_W-1:0]    i_ctx_epoch [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_ctx_flush,
   output logic [NUM_CTX-1:0]    o_ctx_busy,       // reads outstanding, a job held or a descriptor unchecked
   output logic                  o_fault,
   output logic [CTX_W-1:0]      o_fault_ctx,
   output logic [3:0]            o_fault_cause

Each context has a channel buffer of ``HBUF_BEATS`` beats. As soon as a
descriptor is read, its channel block is fetched into the buffer, and the job
is offered (``o_job_valid``) when the whole block has arrived. The job carries
the mode bound at the descriptor read, with ``mode.apri`` taken from
descriptor bit 80 (``i_cfg_active`` and ``i_cfg_pending`` always have it
clear, and bits 127:81 are the reserved field that is checked), the context epoch, its sequence number
(descriptors counted from 0 after enable) and ``bank = seq[0]``. The offer
follows the context state with one cycle of delay, so it rises in the
second RUNNING cycle and can stay high for one cycle after the context has
left RUNNING. ``jmd_sched`` checks the state itself before it grants, so that
cycle is never acted on. The offer counts in ``o_ctx_busy`` until one cycle
after the context enters DRAINING. A grant hands the job to ``jmd_sqrd`` (see
below), and the buffer is refilled with the next block after
``i_hbuf_free``. Buffer beat 0 is the block's first 16
bytes, so the noise variance is in bits 31:0 of beat 0. ``o_ring_cons`` keeps
its value through the flush and is cleared at the end of the first cycle in
which the context is DISABLED.

While the context is DRAINING, ``o_ctx_busy`` also stays high as long as a
descriptor read before the drain is in flight or has arrived and not been
retired. The flag is a register, so it follows the slots a cycle late and
rises in the second DRAINING cycle. ``jmd_ctx`` first looks at the busy
flags in the fifth DRAINING cycle, so it never misses it. This keeps the
drain from sending its flush ahead of a ``DESC_ERR``. A bad descriptor is
never retired, so it holds the flag until the fault has moved the context to
FAULTED. A reset does not wait for it.

The read master ``jmd_axi_rd`` takes a context's read only while the
context's count of reads is below ``i_axi_limit`` of the same cycle. A read
counts from the cycle it is taken up to and including the cycle after its
last beat is accepted, because the beat passes one register first.
No read is taken while ``i_quiesce`` is high. ``o_quiesced`` is ``i_quiesce``
of the same cycle with every tracker free, and the trackers are registers, so
it follows the same count. For example, a read whose last beat is accepted in
cycle t holds it low up to t+1. It is the one path from an input to an output of
``jmd_jobq``. ``jmd_csr`` gates the flag with its own ``CTRL.QUIESCE``
register, so the path is not needed for ``STATUS.QUIESCED`` and could be
dropped.

jmd_sqrd
--------

.. code-block:: systemverilog

   input  logic                  i_job_start,      // the granted job, one cycle after the grant
   input  qr_job_t               i_job,
   output logic                  o_qr_ready,
   output logic                  o_hbuf_rd,
   output logic [CTX_W-1:0]      o_hbuf_rd_ctx,
   output logic [HBUF_INDEX_W-1:0] o_hbuf_rd_beat,
   input  logic [AXI_DW-1:0]     i_hbuf_rd_data,
   output logic                  o_hbuf_free,
   output logic [CTX_W-1:0]      o_hbuf_free_ctx,
   output logic                  o_wr_valid,
   input  logic                  i_wr_ready,
   output logic [STORE_W-1:0]    o_wr_store,
   output logic [CTX_W-1:0]      o_wr_ctx,
   output logic                  o_wr_bank,
   output logic                  o_wr_half,        // Q^H half
   output logic [QH_HALF_W-1:0]  o_wr_data,        // widest store entry, low bits used
   output logic                  o_done,
   output logic [CTX_W-1:0]      o_done_ctx,
   output logic                  o_done_bank,
   output logic [QR_CYCLES_W-1:0] o_done_cycles,
   input  logic [EPOCH_W-1:0]    i_ctx_epoch [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_ctx_busy        // a job of the context is held

``o_qr_ready`` is high when the unit can take a job. The job is started by
``i_job_start`` (driven by ``jmd_jobq`` the cycle after the grant). A job
whose epoch no longer matches ``i_ctx_epoch`` when it is about to write back
is retired with no write and no ``o_done``, and its cycles are not charged.
The QR of a 16 x 8 problem, from ``i_job_start`` to ``o_done``, takes at most
384 cycles when no write is held. The unit reads the whole channel buffer
before it computes and then raises ``o_hbuf_free``, so the next block's
channel can be fetched while the QR runs.

Every started job first enters a one-deep slot, and the engine takes it from
there one cycle later when it is idle. ``o_qr_ready`` is low while the slot is
full, which is one cycle for a job that finds the engine idle and longer for
one that waits behind the running job. A start lowers ``o_qr_ready`` two
cycles after its grant, inside the three cycles in which ``jmd_sched`` makes
no other grant.

Write-back goes in store order: ``Q^H`` half 0, ``Q^H`` half 1, the row
stores of stages 0 to ``NUM_LEVELS-1`` and the soft store, at most one entry
per cycle. ``o_wr_half`` is 0 outside the ``Q^H`` store, the bits of
``o_wr_data`` above the entry are 0, and ``perm[k]`` is 0 for ``k >= Nt``.
``o_done`` follows the last accepted write by one cycle. Because the ``Q^H``
halves go first, ``o_done`` comes at least ``NUM_LEVELS + 2`` cycles after the
last ``Q^H`` write, well past the three cycles ``jmd_chst`` needs to land it.

The epoch is compared in every cycle of write-back. A job that is stale when
its first write would go out writes nothing. A job that turns stale while a
write is held withdraws it, so ``o_wr_valid`` falls without ``i_wr_ready``,
and offers nothing more. The withdrawal is needed because ``jmd_chst`` takes
no write into a flushed bank. Neither case raises ``o_done``. A stale job
still reads its whole buffer and raises ``o_hbuf_free``.

``o_done_cycles`` counts the cycles from the job's entry into the slot to
``o_done``, leaving out any wait behind the running job, so it is the distance
from ``i_job_start`` to ``o_done`` when the engine was idle. It saturates at
1023.

Inside the engine
~~~~~~~~~~~~~~~~~

``jmd_sqrd`` and its datapath ``jmd_sqrd_dp`` only connect their parts, so
each part can be synthesized and laid out alone. The table lists them by the
order in which a job passes through them.

===================== ========================================================================
part                  contents
===================== ========================================================================
``jmd_sqrd_job``      job slot, engine phases, epoch check, write-back registers, ``o_done``
``jmd_sqrd_load``     channel buffer reads, unpacking into matrix rows, shared root requests
``jmd_rsqrt``         reciprocal square root of the noise variance and of each pivot norm
``jmd_sqrd_scalar``   sigma, the soft-output scale, ``r_k`` and ``r_k^2``
``jmd_sqrd_ctrl``     pivot choice, scoreboard and the issue register
``jmd_sqrd_tag``      issue tags delayed to each write-back stage
``jmd_sqrd_matrix``   working matrix ``[H; sigma I]`` in flops
``jmd_sqrd_operand``  operand multiplexers of every lane, no registers
``jmd_sqrd_lane``     four multipliers with rounding, sums and update
``jmd_sqrd_tree``     one adder tree over the lane rows
``jmd_sqrd_accum``    R and norm accumulators, R saturation
``jmd_sqrd_result``   q, the ``Q^H`` rows, the group R entries and the full R
``jmd_sqrd_wb``       store entry of each write-back index, no registers
===================== ========================================================================

An operation issued by ``jmd_sqrd_ctrl`` in cycle t reads its operands
through ``jmd_sqrd_operand`` in cycle t. Its rounded products (q and R'
scaling) are written in ``jmd_sqrd_result`` at t + 2, its updated entries in
``jmd_sqrd_matrix`` at t + 3. Its R sums leave the adder trees at
t + 3 + ``log2(NT_MAX)`` and its norm sums one cycle later.
``jmd_sqrd_tag`` carries the issue fields to each of these points and
decodes which write happens there, and every write sends its feedback pulse
to ``jmd_sqrd_ctrl`` in the same cycle.

The working matrix has ``3 NT_MAX`` rows, cut into three chunks of
``NT_MAX`` rows. Chunks 0 and 1 hold ``H`` and chunk 2 holds ``sigma I``, so
a norm or q takes chunks 0 and 1 in one cycle and chunk 2 in the next, while
R entries and updates take one cycle per chunk. The engine needs
``NR_MAX = 2 NT_MAX``, which both builds meet.

jmd_chst
--------

.. code-block:: systemverilog

   input  logic                  i_wr_valid,
   output logic                  o_wr_ready,
   input  logic [LVL_W+1:0]      i_wr_store,
   input  logic [CTX_W-1:0]      i_wr_ctx,
   input  logic                  i_wr_bank,
   input  logic                  i_wr_half,
   input  logic [QH_HALF_W-1:0]  i_wr_data,
   input  logic                  i_done,
   input  logic [CTX_W-1:0]      i_done_ctx,
   input  logic                  i_done_bank,
   input  logic                  i_load,
   input  logic [CTX_W-1:0]      i_load_ctx,
   input  logic                  i_load_bank,
   input  logic [SEQ_W-1:0]      i_load_seq,
   input  logic [BLK_LEN_W-1:0]  i_load_len,
   input  mode_t                 i_load_mode,
   input  logic                  i_drain,
   input  logic [CTX_W-1:0]      i_drain_ctx,
   input  logic                  i_drain_bank,
   input  logic [NUM_CTX-1:0]    i_ctx_flush,      // banks to FREE
   output bank_info_t            o_bank_info [NUM_CTX][2],
   // Q^H store, read by jmd_rot
   input  logic                  i_qh_rd,
   input  logic [CTX_W-1:0]      i_qh_rd_ctx,
   input  logic                  i_qh_rd_bank,
   input  logic                  i_qh_rd_half,
   input  logic                  i_qh_rd_last,
   output logic [QH_HALF_W-1:0]  o_qh_rd_data,
   // row stores, read by the level stages
   input  logic [NUM_LEVELS-1:0] i_row_rd,
   input  logic [CTX_W-1:0]      i_row_rd_ctx [NUM_LEVELS],
   input  logic [NUM_LEVELS-1:0] i_row_rd_bank,
   input  logic [NUM_LEVELS-1:0] i_row_rd_last,
   output r_row_t                o_row_rd_data [NUM_LEVELS],
   // soft store
   input  logic                  i_soft_rd,
   input  logic [CTX_W-1:0]      i_soft_rd_ctx,
   input  logic                  i_soft_rd_bank,
   input  logic                  i_soft_rd_last,
   output soft_par_t             o_soft_rd_data

A ``Q^H`` write carries one half in the layout above. A row store entry is
``r_row_t`` packed into the low bits, and the soft store entry is
``soft_par_t``.

Read data comes one cycle after the read and then holds until the same
store's next read, whatever writes happen in between. ``jmd_rot`` relies on
this to use the second ``Q^H`` half for three cycles.

A ``last`` read releases its store whether the bank is READY or already
DRAINING, so a ``drain`` that arrives after the last vector's reads still
frees the bank. A DRAINING bank becomes FREE at the end of the cycle of its
final release. If a ``load`` arrives in that cycle the bank goes to LOADING
instead, with every store writable. Every reader reads its store for every
vector, pass-through level stages included, because a store that never sees
its ``last`` read keeps the bank DRAINING.

A write is taken only into a LOADING bank, into a store that has been
released and is not being read in that cycle. ``jmd_sqrd`` writes every store
of the bank for each block (both ``Q^H`` halves, every row store including
the zero rows, and the soft store), so every store of the old block has been
released by the time ``done`` arrives. ``i_ctx_flush`` makes both banks of the
context FREE with every store released, and keeps their ``seq``, ``len`` and
``mode``.

The ``Q^H`` store registers its write port, because its macros' clock pins sit
40 to 65 ps late in the layout's clock tree, and paths from the part's ports
straight into the macros missed hold. A write taken in cycle t waits in the
register and is written in the first cycle after t without a ``Q^H`` read. The
two reads of a vector fall on two consecutive cycles at fixed phases of the
global frame, so the write lands in one of the other two phases (or in any
cycle of a frame without a vector), in t + 1 at the earliest and t + 3 at the
latest. For example, a write taken in the cycle before a vector's half 0 read
waits through both reads and lands in t + 3. A new write is taken only in a
cycle without a read, and the waiting write lands in that cycle, so the
register is never overwritten and ``o_wr_ready`` is the same as for the other
stores. Write-back takes no extra cycle. The register holds the ``CTX_W + 2``
bit entry address, the ``QH_HALF_W`` data bits and a valid bit.

Reads get no bypass from the register, because a read can never meet its
own (context, bank) there. The write enters only a released store of a
LOADING bank, and the bank turns READY only with ``done``, which must come
at least three cycles after the last ``Q^H`` write was taken. An earlier
``done`` would make the bank READY over an entry not yet written.
``jmd_chst_qh_store`` asserts that no read meets a waiting write and that a
write waits at most two cycles, and ``jmd_chst_control`` asserts the
distance of ``done``. A release needs no such care, because the old
block's last read comes before the write is taken. A flush that meets a
waiting write leaves it to land in the FREE bank, which is not read again
before its next block has been written through the same register.

In the full build the ``Q^H`` store and the row stores of stages 5 to 15 map
to ``fakeram7_64x256`` macros (8 for ``Q^H``, one or two per row store).
The smaller row stores and the soft store are flops.

``jmd_chst`` itself only connects its parts, which are synthesized and laid
out one by one:

========================== ===================================================
part                       contents
========================== ===================================================
``jmd_chst_control``       read requests and releases of every store, one
                           ``jmd_chst_bank`` per (context, bank), the choice
                           of the store a write enters and ``o_wr_ready``
``jmd_chst_qh_store``      the ``Q^H`` RAM and its write register
``jmd_chst_row_store``     the row RAMs of a run of level stages, in two
                           instances: stages 0 to ``NUM_LEVELS/2 - 1`` and
                           the rest
``jmd_chst_soft_store``    the soft store RAM
========================== ===================================================

The control gives each store a write strobe (``o_store_wr``, one bit per
store identifier) that is high only in a cycle without a read of that store.
A row or soft store takes its address from its read port while it reads and
from ``i_wr_ctx`` and ``i_wr_bank`` otherwise. The ``Q^H`` store takes it from
its read port or from its write register, which captured ``i_wr_ctx``,
``i_wr_bank`` and ``i_wr_half``. The row stores are split in two because
together they come to about 40,500 cells in the reduced build
(``make synth-reduced-jmd_chst_row_store``), more than one layout run should
hold.

jmd_rot
-------

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  vec_tag_t              i_tag,
   input  logic [SMP_WORD_W-1:0] i_data,
   output logic                  o_qh_rd,
   output logic [CTX_W-1:0]      o_qh_rd_ctx,
   output logic                  o_qh_rd_bank,
   output logic                  o_qh_rd_half,
   output logic                  o_qh_rd_last,
   input  logic [QH_HALF_W-1:0]  i_qh_rd_data,
   output logic                  o_valid,          // root frame for the level chain
   output vec_tag_t              o_tag,
   output logic [NUM_LEVELS-1:0][Z_W-1:0] o_z,
   output surv_t [K_PER_CYCLE-1:0] o_surv         // beats 0..3

``o_z[2k]`` is ``Re z_k`` and ``o_z[2k+1]`` is ``Im z_k``. The root frame
has survivor 0 valid with metric 0 and symbols 0, every other survivor
invalid. The latency from ``i_valid`` to ``o_valid`` is exactly 11 cycles
in the full build and 10 in the reduced build (``make test-rot`` checks it
on every frame of the full build).

``jmd_rot`` reads ``Q^H`` half 0 in the cycle of ``i_valid`` and half 1 in
the next cycle, and sets ``o_qh_rd_last`` on the half 1 read of a vector
with ``blk_last``. ``i_tag`` and ``i_data`` are sampled with ``i_valid``
only.

The 32 complex multipliers work for four cycles on each vector. The store
output is registered together with the matching samples before it reaches a
multiplier, and every sum after the multipliers is a two-operand add in its
own register stage. We add the rounding constant as an increment by bit 13
of the row total in the saturation stage, which needs no adder level of its
own. In cycles after ``i_valid``:

===== ============================================================
cycle step
===== ============================================================
1     half 0 read data, operands for rows 0 to 3 on feeds 0 to 7
2     half 1 read data, operands for rows 4 to 7 on feeds 0 to 7
3     operands for every row on feeds 8 to 11
4     operands for every row on feeds 12 to 15
4-7   products of the operands of cycles 1 to 4
4-7   adder tree of feeds 0 to 7, for rows 0 to 3 first
6-8   adder tree of each quarter of the feeds
8     feeds 0 to 7 plus feeds 8 to 11
9     plus feeds 12 to 15
10    rounding and saturation
11    ``o_valid``
===== ============================================================

The reduced build has one adder level less in each tree.

``jmd_rot`` only connects its parts. ``jmd_rot_operand`` holds the frame
phases, the ``Q^H`` read requests, the captured vector and tag, the operand
steering and the operand registers, and drives the root frame out.
``jmd_rot_sum`` holds the adder trees, the row totals and the rounding and
saturation stage, which ``jmd_rot_operand`` enables with ``o_total_valid`` in
cycle 10 (9 in the reduced build). The ``ROT_CMUL`` instances of ``jmd_cmul``
sit between the two in ``jmd_rot``.

jmd_lvl and jmd_bmrg
--------------------

``jmd_level`` is one level stage, ``jmd_lvl`` feeding ``jmd_bmrg``. All three
have parameter ``STAGE`` (0 to ``NUM_LEVELS-1``) and handle real row
``r = NUM_LEVELS - 1 - STAGE``. The stage's ports are:

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  vec_tag_t              i_tag,
   input  logic [NUM_LEVELS-1:0][Z_W-1:0] i_z,
   input  surv_t [K_PER_CYCLE-1:0] i_surv,
   output logic                  o_row_rd,
   output logic [CTX_W-1:0]      o_row_rd_ctx,
   output logic                  o_row_rd_bank,
   output logic                  o_row_rd_last,
   input  r_row_t                i_row_rd_data,
   output logic                  o_valid,
   output vec_tag_t              o_tag,
   output logic [NUM_LEVELS-1:0][Z_W-1:0] o_z,
   output surv_t [K_PER_CYCLE-1:0] o_surv

The latency from ``i_valid`` to ``o_valid`` is 16 cycles in the full build
and 15 in the reduced build, the same for every stage and mode
(``make test-lvl`` checks it on every frame). The survivors out are the list
of the search step in ``interface.rst`` with the list size of ``i_tag.k``,
and entries at rank ``K`` or more are invalid. An invalid survivor's metric
and symbols are undefined, and a valid survivor's symbols below row ``r`` are
zero. ``o_tag`` is ``i_tag`` unchanged. ``o_z`` carries the rows of ``i_z``
below ``r`` and is zero from row ``r`` up, because no later stage reads
those rows.

The stage reads its row in the cycle of ``i_valid``, with ``o_row_rd_last``
equal to ``i_tag.blk_last``, and uses the data in the next cycle. A
pass-through stage reads it too, so that its store is released. The stage
relies on the row as the QR writes it: ``rd`` below 2^17, ``rd2`` equal to
``rd`` squared, and ``u[j]`` used only for ``j > r``. Parent symbols above
row ``r`` must be odd or zero. Assertions check these inputs.

A stage with ``r >= 2 Nt`` gives each parent one child with the parent's
metric and symbol 0, so a sorted list comes out unchanged. The chain only
ever shows such a stage the root list.

Inside the stage
~~~~~~~~~~~~~~~~

``jmd_lvl`` takes the ``K_PER_CYCLE`` parents of each beat through five
register stages: symbol decode, interference cancellation, the products
``b^2`` and ``b rd`` beside the threshold compares and the Schnorr-Euchner
order, and one sum per child. The row multiples ``u``, ``3u``, ``5u`` and
``7u``, the thresholds ``k rd`` and the multiples of ``rd2`` are formed once
per frame and shared by the lanes. The child's metric is::

   SATU((64 m_p + 32 + b^2 - 2 s (b rd) + s^2 rd2) >> 6, 22)

which equals the specified two-step result, because an increment that
saturates also saturates the sum. The sum is formed modulo 2^41, which
holds every value it can take. Each parent makes ``min(K_MAX, 8)`` children,
of which the first ``min(K, P)`` are valid, and its valid children leave in
order of their metrics.

``jmd_lvl`` has no logic of its own. It wires three parts in a chain along
those register stages, so that each part can be synthesized and laid out
alone, and every signal that passes between two parts comes straight from a
register.

===================== ========== ==========================================================
part                  stages     contents
===================== ========== ==========================================================
``jmd_lvl_cancel``    1 to 3     row read, input register, symbol decode, row multiples,
                                 interference cancellation
``jmd_lvl_enumerate`` 4          thresholds, nearest point, Schnorr-Euchner order, ``b^2``
                                 and ``b rd``
``jmd_lvl_metric``    5          multiples of ``rd2``, child sums and saturation
===================== ========== ==========================================================

Only ``jmd_lvl_cancel`` depends on ``STAGE``, so the other two parts are the
same in every level stage. The values of the frame's row travel one stage
ahead of the parents. Each part marks the cycle in which its row registers
take the new frame with a strobe (``o_row_valid``), and the next part loads
its own row registers from them in that cycle. The boundaries, counted in
cycles after ``i_valid`` of the frame's first beat:

=========== ================================================ ========= ====================================
part        signals                                          cycles    meaning
=========== ================================================ ========= ====================================
cancel      ``o_row_valid``                                  2         row registers take the new frame
cancel      ``o_rd``, ``o_rd2``, ``o_pass``, ``o_mod``,      2 to 5    the row's ``rd`` and ``rd2``, the
            ``o_k``                                                    pass-through flag, modulation and
                                                                       list size. ``jmd_lvl_metric``
                                                                       registers ``o_rd2`` at its port
cancel      ``o_parent_valid``, ``o_parent_metric``,         3 to 6    each beat's parents with their
            ``o_residual``                                             residual ``b``
enumerate   ``o_row_valid``                                  3         ``jmd_lvl_metric`` forms the
                                                                       multiples of ``rd2``
enumerate   ``o_child_*``, ``o_square``, ``o_product``,      4 to 7    children in Schnorr-Euchner order,
            ``o_parent_metric``                                        each parent's ``b^2``, ``b rd`` and
                                                                       metric
metric      ``o_valid``                                      5         first beat of children
metric      ``o_child_valid``, ``o_child_metric``,           5 to 8    the children with their metrics
            ``o_child_sym``
=========== ================================================ ========= ====================================

``jmd_lvl_enumerate`` hands each child to ``jmd_lvl_metric`` as its symbol
and the terms of ``2 |s| (b rd)``: the magnitude code ``(|s| - 1) / 2``
(``o_child_mag``), a zero flag and two subtract flags. The term is
``(b rd) << (mag + 1)`` plus ``(b rd) << 1`` for ``|s|`` of 3 and 5, or
minus it for 7. Bit 0 of ``o_child_sub`` subtracts the first shift and bit 1
the second, which folds the sign of ``s`` in.

``jmd_bmrg`` sorts records by the key (invalid, metric, parent rank, child
rank). An invalid child's metric is forced to all ones, so every key is
unique and every input list is sorted, and bitonic merges then give exactly
the specified list. Each beat's lane lists are merged pairwise into a
partial list of ``K_MAX``. Beat 0's partial list waits for beat 1's, and beat
2's for beat 3's, in the pair merge, and the two results meet in the final
merge. Three compare-exchange layers share a register stage, so no
rank-based merge is needed.

=================== ==================== ====================
step                full build           reduced build
=================== ==================== ====================
``jmd_lvl``         5 cycles             5 cycles
beats 1 to 3        3 cycles             3 cycles
per-beat tree       9 layers, 3 cycles   4 layers, 2 cycles
pair merge          5 layers, 2 cycles   4 layers, 2 cycles
final merge         5 layers, 2 cycles   4 layers, 2 cycles
gather              1 cycle              1 cycle
total               16 cycles            15 cycles
=================== ==================== ====================

The parents' symbol paths and the frame's tag wait in a ring of five frame
slots. Each output beat gathers its survivors' paths by parent rank and
adds the new symbol at row ``r``. The rows of ``z`` below ``r`` pass along a
chain of four registers instead (one in ``jmd_lvl``, three in
``jmd_bmrg``), each loaded in the last cycle its predecessor holds the
frame. That takes fewer copies than the ring and needs no read
multiplexer.

The pair's internal ports, from ``jmd_lvl`` to ``jmd_bmrg``:

============== ======================================== ==============================================
port           width                                    meaning
============== ======================================== ==============================================
o_head_valid   1                                        frame head, one cycle after ``i_valid``
o_head_tag     ``vec_tag_t``                            the frame's tag
o_head_z       ``max(r, 1) x Z_W``                      ``z`` below row ``r``, held four cycles
o_path         ``K_PER_CYCLE x max(STAGE, 1) x SYM_W``  each beat's parent symbols on rows ``r+1`` up
o_valid        1                                        first beat of children, five cycles after ``i_valid``
o_child_valid  ``K_PER_CYCLE x CHILDREN``               child valid flags
o_child_metric ``K_PER_CYCLE x CHILDREN x METRIC_W``    child metrics
o_child_sym    ``K_PER_CYCLE x CHILDREN x SYM_W``       child symbols at row ``r``
============== ======================================== ==============================================

``o_path`` follows the head over the four beats of the frame, and the
children follow four cycles later in the same beat order.

Stage 15 of the full build synthesizes to 180,726 ASAP7 cells and meets
400 MHz at the slow corner with 747.8 ps of worst setup slack
(``make synth-jmd_level``, OpenSTA with an ideal clock and no wire load, see
the unit synthesis table in ``implementation.rst``). Its worst path is in
the merge network of ``jmd_bmrg``. Stage 15 carries no ``z``, so other stages
are larger by their ``z`` chain, ``4 r Z_W`` registers for row ``r``.

In the reduced build ``jmd_lvl`` at stage 7 synthesizes to 40,981 cells
(``make synth-reduced-jmd_lvl``). Its three parts, synthesized alone for
layout, come to more, as the parts table of ``implementation.rst`` shows.
They hold 2,033 flip-flops against 2,016 in the whole, so nearly all of
the difference is combinational logic that the mapper builds differently
when each part is its own netlist. The count moves with the hierarchy alone,
since the same logic written as one module, before the split, gave 44,542
cells with the same target.

jmd_soft
--------

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  vec_tag_t              i_tag,
   input  surv_t [K_PER_CYCLE-1:0] i_surv,
   input  logic                  i_apr_valid,      // from jmd_apri, with i_valid
   input  logic [LLR_PER_VEC-1:0][LLR_W-1:0] i_apr_llr,
   output logic                  o_soft_rd,
   output logic [CTX_W-1:0]      o_soft_rd_ctx,
   output logic                  o_soft_rd_bank,
   output logic                  o_soft_rd_last,
   input  soft_par_t             i_soft_rd_data,
   output logic                  o_valid,
   output soft_vec_t             o_vec

``o_vec.llr[n]`` is LLR ``n`` of the vector in stream order, the rest zero.

``jmd_soft`` turns the final list and the vector's a priori LLRs into
extrinsic LLRs with the arithmetic of the interface specification (soft
output with a priori LLRs). We add to each entry's scaled distance the a
priori penalty of its bits, re-sort the list by that a posteriori metric, find
each bit's counter-hypothesis in the new order and subtract the bit's a priori
LLR from the metric difference. The latency from ``i_valid`` to ``o_valid`` is
exactly 10 cycles, one more than without the a priori arithmetic. A vector
whose a priori LLRs are all zero gets the LLRs of the previous release bit for
bit.

``i_apr_llr[n]`` is the a priori LLR ``n`` of the vector in output order, the
order of ``o_vec.llr``, and arrives in the cycle of ``i_valid`` together with
``i_apr_valid``, which is high for every vector. It is zero for a vector of a
block without the flag and above ``Nt x 2 x b``. A value of -128 is read as
-127 when it is captured. An ``i_apr_valid`` that differs from ``i_valid`` is
a design error and is asserted against.

``jmd_soft`` reads the soft store from registers one cycle after
``i_valid``, with ``o_soft_rd_last`` equal to ``i_tag.blk_last``, and keeps
the parameters it gets in the cycle after the read. Each survivor's distance
to list entry 0 waits one cycle for the scale to arrive. The valid survivors
must be sorted by metric, as the level chain delivers them, since that
distance is taken as unsigned. Only ``perm[k]`` for ``k < Nt`` is used, and a
user that none of them names gets zero LLRs. When two streams name the same
user, the later stream carries that user's bits and a priori LLRs, as in the
output mapping. A user named by no stream would add the same penalty to every
entry, which changes neither the order nor any metric difference, so its a
priori LLRs are not used.

The schedule below counts cycles from ``i_valid``. Beat ``b`` of the list
(survivors ``b K_PER_CYCLE`` onwards) arrives in cycle ``b``, and frames come
at least four cycles apart, so every register that a frame still needs
after its next frame has started is copied on once.

===== ==========================================================================
cycle step
===== ==========================================================================
0     a priori LLRs captured, beat 0 captured and its distances formed
2     soft store data, per-level penalty tables built with ``perm``
b + 2 two 11 x 25 partial products of beat ``b``'s distances
b + 3 their sum, and the penalties of beat ``b`` looked up and summed
b + 4 ``m_i = min(RND(dist scale_m, scale_s), 8191) + p_i`` for beat ``b``
8     re-sort, decision and counter-hypotheses
9     user order, ``SAT(L_D - L_A)`` or the clamp
10    ``o_valid``
===== ==========================================================================

The penalty table of a real level holds, for each Gray code of the level,
the sum over its bits of ``max(0, L_A)`` for a bit at 1 and ``max(0, -L_A)``
for a bit at 0 (at most 381 for three bits). An entry's penalty is then one
look-up per level and a sum of ``NUM_LEVELS`` terms, 16 in the full build,
instead of a sum over 48 bits. For example, at 16QAM with a priori LLRs 20
and -5 on a dimension's two bits, Gray code ``10`` costs 20 + 5 = 25 and code
``01`` costs 0.

The re-sort compares all pairs of entries in one cycle (120 comparisons of
14-bit metrics at K 16), keyed by validity, metric and list rank, so it is
stable. The new order is kept as this matrix rather than as a moved list. The
decision is the entry that comes before every other one. For a bit, the
counter-hypothesis is the valid entry other than the decision that has no
entry with the same bit value ahead of it, since every entry ahead of the
first differing entry agrees with the decision. In cycle 9 the counter's
metric less the decision's, or the reverse for a decision bit of 1, less
``L_A`` is one three-input sum, saturated to -127..127.

``jmd_soft`` holds the metric lanes, the user mapping and the output, and
has two parts:

==================== ==========================================================
part                 contents
==================== ==========================================================
``jmd_soft_prior``   bit costs, penalty tables in user order, their placement
                     on the sorted levels and the per-beat look-up and sum
``jmd_soft_sort``    pairwise comparisons, decision, counter-hypothesis of
                     every level and bit, a copy of the metrics
==================== ==========================================================

The assertions of ``jmd_soft_sort`` check that the order is a permutation of
the entries sorted by key, and that each counter-hypothesis is the first
entry of the new order whose bit differs from the decision's. Those of
``jmd_soft`` and ``jmd_soft_prior`` check that no frame overwrites a register
that the frame before it still needs.

jmd_egress
----------

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  soft_vec_t             i_vec,
   output logic [EGR_AVAIL_W-1:0] o_words_avail [NUM_CTX],
   input  logic                  i_rsv,
   input  logic [CTX_W-1:0]      i_rsv_ctx,
   input  logic [EGR_GRP_W-1:0]  i_rsv_words,
   output logic                  o_llr_tvalid,
   input  logic                  i_llr_tready,
   output logic [LLR_DATA_W-1:0] o_llr_tdata,
   output logic [LLR_PER_BEAT-1:0] o_llr_tkeep,
   output logic                  o_llr_tlast,
   output logic [CTX_W-1:0]      o_llr_tid,
   input  logic                  i_lcr_valid,
   input  logic [CTX_W-1:0]      i_lcr_ctx,
   input  logic [CREDIT_W-1:0]   i_lcr_count,
   output logic                  o_lab_valid,
   output logic [CTX_W-1:0]      o_lab_ctx,
   input  logic [EGR_LIMIT_W-1:0] i_egr_rsv [NUM_CTX],
   input  logic [EGR_LIMIT_W-1:0] i_egr_ceil [NUM_CTX],
   input  logic [EPOCH_W-1:0]    i_ctx_epoch [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_ctx_flush,
   output logic [NUM_CTX-1:0]    o_ctx_busy,       // words held or a flush in progress
   output logic                  o_stat_vec,       // a vector was written
   output logic [CTX_W-1:0]      o_stat_vec_ctx,
   output logic                  o_stat_blk,       // a block's last beat left
   output logic [CTX_W-1:0]      o_stat_blk_ctx

``o_words_avail[c]`` is the number of words a reservation of context ``c``
can take now: the words left in its open page plus 16 for each page it can
still obtain (unused reserve pages, and free shared pages up to its ceiling).
A reservation allocates every page the group will touch, so the words of an
issued group are always there. The value reflects a reservation within two
cycles. ``jmd_sched`` reserves at most once every four cycles, from
registers, and never more words than ``o_words_avail`` shows. New pages come from the context's unused
reserve first and then from the shared pages, and a page that goes back is
counted as a shared page first.

The egress RAM is written on even cycles and read on odd cycles. Groups arrive
whole and in issue order, so one packing register serves every context. A
group starts on a fresh word, and its last word is written when its last
vector arrives, with its upper half unused when the group ends in the lower
beat. Each word keeps its beat count, ``TLAST`` and the byte count of a partial
last beat. On odd cycles a round-robin pick reads the head word of a context
that has a written word and at least one credit, and sends as many of the
word's beats as its credits cover:

============================================ ==================== =============
head word                                    beats sent           word
============================================ ==================== =============
half word (one beat)                         low                  done
full word, two credits or more               low and high         done
full word, one credit                        low                  half-sent
half-sent word                               high                 done
============================================ ==================== =============

A half-sent word stays at the head of its chain with the context's
``second_r`` flag set, and the pick that finds the flag reads the word again
and sends only its high beat. The arbiter moves past the context after each
pick, so other contexts are served between the two halves. A context that
runs out of credit in the middle of a word costs one pick per beat instead of
one per two beats. Each pick charges its beats to the credit count in the
cycle after the pick, and the next pick, two cycles later at the earliest,
already sees the charge. The beats wait in a four-beat buffer that drives the
stream. A word is released, and its space counted back, once, when its last
beat is accepted. A page goes back to the pool with the release of its
sixteenth word.

Vectors whose epoch is stale are dropped. Their words stay reserved until the
context's flush, which releases everything the context holds. At a flush the
context is no longer picked, the beats already picked leave, then its pages
are freed, ``second_r`` is cleared and ``o_lab_valid`` is sent once. The high
beat of a word that was half-sent at the flush is dropped with the rest and
never charged to the credits. ``o_ctx_busy[c]`` stays high until that abort
has been sent. The credit count is kept. A drain raises the flush only after
the last word has been released, so a half-sent word always finishes first.

``jmd_egress`` only wires its parts together, so each of them can be
synthesized and laid out alone:

==================== ==========================================================
part                 contents
==================== ==========================================================
``jmd_egress_pack``  packing register and the queue of up to three words
``jmd_egress_rsv``   reservations, pages and words counted per context,
                     ``o_words_avail``, the flush and the abort
``jmd_page_pool``    free map and page owners
``jmd_egress_chain`` page links, each context's newest page and its write and
                     read pointers
``jmd_egress_store`` word RAM (1,024 x 256 bits), metadata RAM (1,024 x 3 bits),
                     head metadata, the even and odd phase and the pick
``jmd_egress_out``   beat buffer, credits, beats in flight and word release
==================== ==========================================================

The parts meet at a few signals. The store writes the packer's head word in
the cycle it asserts ``write``, at the address the chain's write pointer of
that context gives, and the chain and the counts of ``jmd_egress_rsv``
advance in the same cycle. A pick reads at the chain's read pointer, and
unless it splits the word it raises ``pick_done`` (one bit per context),
which moves the reader and takes one word off the context's ready count. A
released word whose slot is the last of its page frees the page, and the
chain raises ``page_free`` for the pool and the page counts. The flush of
``jmd_egress_rsv`` (``finish``) clears the context in every part in the same
cycle. For example, a reservation of 10 words with 4 words left in the open
page makes ``jmd_egress_rsv`` count one new page and ask the pool for it in
the next cycle, and the chain links that page behind the open one.

jmd_ctx
-------

.. code-block:: systemverilog

   input  logic [NUM_CTX-1:0]    i_cmd_enable,
   input  logic [NUM_CTX-1:0]    i_cmd_drain,
   input  logic [NUM_CTX-1:0]    i_cmd_reset,
   input  logic                  i_fault,
   input  logic [CTX_W-1:0]      i_fault_ctx,
   input  logic [3:0]            i_fault_cause,
   input  logic                  i_len_fault,
   input  logic [CTX_W-1:0]      i_len_fault_ctx,
   input  logic                  i_apr_fault,      // length mismatch, from jmd_sched
   input  logic [CTX_W-1:0]      i_apr_fault_ctx,
   input  logic                  i_apr_end_fault,  // fifth block end, from jmd_apri
   input  logic [CTX_W-1:0]      i_apr_end_fault_ctx,
   input  logic [NUM_CTX-1:0]    i_busy_jobq,
   input  logic [NUM_CTX-1:0]    i_busy_sqrd,
   input  logic [NUM_CTX-1:0]    i_busy_sched,
   input  logic [NUM_CTX-1:0]    i_busy_ingress,
   input  logic [NUM_CTX-1:0]    i_busy_egress,
   input  logic [NUM_CTX-1:0]    i_busy_apri,
   input  bank_info_t            i_bank_info [NUM_CTX][2],
   input  logic                  i_issue,          // = sched o_rd_valid
   input  logic [CTX_W-1:0]      i_issue_ctx,
   input  logic                  i_retire,         // = soft o_valid
   input  logic [CTX_W-1:0]      i_retire_ctx,
   output ctx_state_e            o_ctx_state [NUM_CTX],
   output logic [EPOCH_W-1:0]    o_ctx_epoch [NUM_CTX],
   output logic [EPOCH_W-1:0]    o_state_epoch [NUM_CTX],  // to jmd_csr
   output logic [NUM_CTX-1:0]    o_ctx_enable,     // pulse to the units
   output logic [NUM_CTX-1:0]    o_ctx_flush,      // pulse to the units
   output logic [4:0]            o_fault_cause [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_evt_fault,      // pulses to jmd_csr
   output logic [NUM_CTX-1:0]    o_evt_reset_done,
   output logic [NUM_CTX-1:0]    o_evt_drain_done,
   // statistics
   input  logic                  i_stat_drop,
   input  logic                  i_stat_proto,
   input  logic [CTX_W-1:0]      i_stat_ctx,
   input  logic                  i_stat_vec,
   input  logic [CTX_W-1:0]      i_stat_vec_ctx,
   input  logic                  i_stat_blk,
   input  logic [CTX_W-1:0]      i_stat_blk_ctx,
   input  logic                  i_stat_qr,
   input  logic [CTX_W-1:0]      i_stat_qr_ctx,
   input  logic                  i_stat_apr_drop,
   input  logic [CTX_W-1:0]      i_stat_apr_ctx,
   input  logic [NUM_CTX-1:0]    i_stat_clr,
   output logic [31:0]           o_stat [NUM_CTX][7]  // VEC, BLK, DROP, PROTO, QR, APR_DROP, APR_LEN

A reset or drain completion raises ``o_ctx_flush`` for one cycle and then
waits until ``i_busy_ingress``, ``i_busy_egress`` and ``i_busy_apri`` fall
before it reports completion.

``i_apr_fault`` and ``i_apr_end_fault`` both raise cause bit 4
(``APRI_ERR``) under the same rules as the other causes, and each pulse
counts one in ``STAT_APR_LEN`` in every context state, so the two in one
cycle for one context count two. ``i_fault_cause`` from ``jmd_jobq`` keeps
its four bits.

The context has two epochs. ``o_state_epoch`` is the one ``CTX_STATE``
shows, and every ``RESET`` increments it, also while RESETTING. The units tag
work with ``o_ctx_epoch``, which moves only on the ``RESET`` that starts a
reset. All work in flight then carries the tag from before the reset, and
``RESET`` writes repeated while RESETTING could otherwise bring the 4-bit
epoch back to that tag and let the work through. For example, after a reset
from epoch 5 with two more ``RESET`` writes while RESETTING, ``CTX_STATE``
shows epoch 8 and the work tags carry 6. A ``RESET`` while RESETTING does not
restart the reset. It raises no second flush, sample-credit clear, LLR abort
or ``RESET_DONE``, except that one in the reset's last cycle keeps the context
RESETTING for one more cycle.

``o_fault_cause`` is kept through the flush and cleared with the return to
DISABLED. Commands and ``i_stat_clr`` act at the end of the cycle in which
they are high.

jmd_csr
-------

.. code-block:: systemverilog

   // AXI4-Lite (see interface.rst) and o_irq
   // to jmd_jobq
   output logic [AXI_AW-1:0]     o_ring_base [NUM_CTX],
   output logic [3:0]            o_ring_size [NUM_CTX],
   output logic [15:0]           o_ring_prod [NUM_CTX],
   input  logic [15:0]           i_ring_cons [NUM_CTX],
   output logic [3:0]            o_axi_limit [NUM_CTX],
   output logic                  o_quiesce,        // no read may be taken
   input  logic                  i_quiesced,
   output mode_t                 o_cfg_active [NUM_CTX],
   output mode_t                 o_cfg_pending [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_cfg_pending_valid,
   output logic [15:0]           o_cfg_pending_idx [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_cfg_apply,
   // shares and space
   output logic [4:0]            o_weight [NUM_CTX],
   output logic [7:0]            o_rate [NUM_CTX],
   output logic [7:0]            o_ceil [NUM_CTX],
   output logic [7:0]            o_smp_ceil [NUM_CTX],
   output logic [7:0]            o_egr_rsv [NUM_CTX],
   output logic [7:0]            o_egr_ceil [NUM_CTX],
   output logic [7:0]            o_apr_ceil [NUM_CTX],
   input  logic [7:0]            i_apr_free_pages, // POOLS[15:8]
   // contexts
   output logic [NUM_CTX-1:0]    o_cmd_enable,
   output logic [NUM_CTX-1:0]    o_cmd_drain,
   output logic [NUM_CTX-1:0]    o_cmd_reset,
   input  ctx_state_e            i_ctx_state [NUM_CTX],
   input  logic [EPOCH_W-1:0]    i_ctx_epoch [NUM_CTX],  // o_state_epoch of jmd_ctx
   input  logic [NUM_CTX-1:0]    i_ctx_flush,      // not used
   input  logic [4:0]            i_fault_cause [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_evt_fault,
   input  logic [NUM_CTX-1:0]    i_evt_reset_done,
   input  logic [NUM_CTX-1:0]    i_evt_drain_done,
   input  logic [31:0]           i_stat [NUM_CTX][7],
   output logic [NUM_CTX-1:0]    o_stat_clr

``o_quiesce`` rises in the cycle in which the write that sets
``CTRL.QUIESCE`` is performed, one cycle before the write takes effect,
because a read that ``jmd_jobq`` takes in a cycle is presented on AR in the
next one. It falls when a write that clears the bit takes effect.
``STATUS.QUIESCED`` is ``i_quiesced`` while the register bit is set.

``o_cmd_enable``, ``o_cmd_drain``, ``o_cmd_reset`` and ``o_stat_clr`` are
one-cycle pulses in the cycle in which the ``CTX_CMD`` or ``STAT_CLR`` write is
performed. They are decoded from the held write without a register and carry
every bit written. ``jmd_ctx`` applies the commands that fit its state in that
cycle, so ``CTX_STATE`` and the counters change from the next cycle.
``RING_PROD``, ``RING_CONS`` and the pending configuration read as 0, and
leave on the ports as 0, in the cycle that carries ``i_evt_reset_done`` or
``i_evt_drain_done``, which is the first DISABLED cycle. The registers are
cleared at the end of that cycle, unless a ``RING_PROD`` write or a commit
performed in it sets them again. An ``EGR_RSV`` write is taken only when the reserves
still fit the pool and the new reserve covers ``o_cfg_active`` and, while
``o_cfg_pending_valid`` is set, ``o_cfg_pending``. A ``RATE`` write is taken
only when it keeps the committed shares within the bound of the interface
specification. ``jmd_csr`` keeps the sum of ``2 rate + 3`` over the committed
contexts in a register, so a write is checked against that sum less the
context's own old term.

``o_apr_ceil`` is ``APR_CEIL``, written only while the context is DISABLED,
like ``o_smp_ceil``. Its reset value is ``APR_SHARED_PAGES / 2``.
``POOLS[15:8]`` reads ``i_apr_free_pages`` and ``CAPS[31]`` is a constant 1.
``STAT_CLR`` clears all seven counters of the context. Every mode ``jmd_csr``
drives has ``apri`` clear, because the flag comes from the descriptor.

Latency budget
--------------

================================ ======
step                             cycles
================================ ======
issue to sample word (ingress)   4
rotation                         11
level stage, each of NUM_LEVELS  18
soft output                      10
egress write to first beat       6
================================ ======

Scheduler shares
----------------

``jmd_sched`` keeps two share accounts with the same rules, one for pipeline
slots and one for QR engine time. Each context has three counters in each
account: a committed-rate token bucket, a ceiling token bucket and a deficit.
Every use is charged to all three. A vector costs one slot. It is charged
when its group starts, with the group length, which comes to one per vector
issued. A QR job is charged with ``i_qr_done_cycles`` when ``i_qr_done``
arrives, so a job retired without ``o_done`` costs nothing.

Because a QR job is charged only when it finishes, the QR account counts
for each context the jobs granted and not yet charged (at most three). The
committed-bucket check of the committed tier and the ceiling check of every
tier then ask for one token plus 1,023 cycles, the largest charge, for each
of those jobs. A job granted while the bucket passes this check can never
take the bucket below -1,022 cycles, so no charge is clipped at the floor of
-1,024. Without the reservation, a context alone on the engine with a
ceiling would take a second job into the engine's one-deep slot while its
first one runs, and most of the second charge would be lost at the floor. A flush
clears the count, which also covers a job that a context reset retires
without ``i_qr_done``, because every such reset ends in a flush. The slot
account charges a group when it starts and needs no count.

=================================== ========================== ===========================
quantity                            slot account               QR account
=================================== ========================== ===========================
unit                                one slot (vector)          one QR cycle
committed refill, per frame/cycle   ``(rate + 1.5)/256`` slot  ``(rate + 1.5)/256`` cycle
ceiling refill, per frame/cycle     ``ceil/256`` slot          ``ceil/256`` cycle
bucket cap (start value)            32 slots                   2048 cycles
bucket floor                        -16 slots                  -1024 cycles
deficit quantum                     16 x weight                1024 x weight
deficit floor                       -272 slots                 -17408 cycles
=================================== ========================== ===========================

The slot buckets refill once per frame and the QR buckets once per cycle,
with nine fractional bits. A committed bucket whose ``i_rate`` is 0 does not
refill. The extra 1.5/256 on the committed refill makes up for the wait
behind a group in progress (see below). A weight of 0 counts as 1 and a
weight above 16 as 16. Reset and ``i_ctx_flush`` set both buckets to their
cap and the deficit to 0, and the flush also restarts the block count at 0.
When ``i_rate`` or ``i_ceil`` of a context changes, its deficit is raised to
one unit (1 slot, 1 QR cycle) in the next cycle if it is lower, so a context
whose commitment is removed takes its next credit turn instead of climbing
back from the floor over many refills.

In the QR account the change also sets a turn flag for the context. The
flag sits above the deficit in the credit order and keeps the deficit at one
unit or more, also after a charge, until the context is granted a job outside
the committed tier. A flush clears it. The lift alone would not be enough
there. Served by the largest deficit, a context at one QR cycle of credit
waits for every context holding more to spend down, and a job granted
before the change is charged when it finishes and takes the lifted deficit
negative again. Every ``RATE`` change gives one such turn. ``test-sched``
clears the 25% commitment of a weight-1 context among 15 contexts of weight
16, with and without a job of its own running, and checks that its next QR
grant comes within 16 cycles of the end of the engine's job.

A pick chooses among the contexts that request, in this order.

1. A context whose ceiling bucket holds less than one whole token is left
   out. A ceiling of 0 means no ceiling. In the QR account the bucket must
   also hold 1,023 cycles for each job granted and not yet charged.
2. A context with a nonzero ``i_rate`` and at least one whole token in its
   committed bucket (with the same reservation in the QR account) is served
   first. Among such contexts the one with the
   most whole tokens wins, and on a tie the first one after the context
   served last from this tier.
3. Otherwise a context with a positive deficit is served. The slot account
   takes them round robin. The QR account serves a context with its turn
   flag set first and then the one with the largest deficit, and a tie goes
   to the first one after the context served last outside the committed
   tier.
4. If no requester has credit but a backlogged context that cannot go right
   now (its bank is not ready, its egress space is short, or the next group
   of its open block has not arrived) still has some,
   a requester whose deficit is above minus one quantum may borrow. No refill
   happens, so the blocked context keeps its turn.
5. Otherwise a requester is served and every deficit is refilled: a positive
   deficit becomes one quantum and any other one gains one quantum. The
   requester is one whose deficit is above minus one quantum if there is one,
   so a context that lives on its committed share (with its deficit at the
   floor) does not also take refill turns.

Round robin continues from the context served last in that tier. Because a
committed slot is also charged to the deficit, the two shares do not add up,
and a context that lives on its committed share keeps its deficit at the
floor. A context gets its committed share or its weighted share of what the
other contexts' commitments leave, whichever is larger. For example, four backlogged
contexts weighted 8:4:2:2 with full groups get 128, 64, 32 and 32 slots per
refill, one group at a time in turn, which is 50%, 25%, 12.5% and 12.5%.

A context committed to 25% (``rate`` 64) among 15 others of equal weight
gets its committed share, since its weighted share would be 6.25%. Groups
are not split, so when its bucket reaches a token it can wait up to 16
frames for another context's group to end. The bucket keeps filling during
the wait, which evens out over a long run, but a 16,384-cycle window that
starts after a short wait and ends in a long one would come out up to one
group short. The extra 1.5/256 adds 24 slots per window, more than the group
that can be lost, so the context gets at least 1,024 of the 4,096 slots in
every window and about 25.6% over a long run. Several committed contexts wait
for one another too. In round robin, a large commitment would wait a whole
round of small ones while its bucket overflows at the cap, so the committed
tier serves the context owed the most tokens instead. The comparison is a
tree over the whole tokens, log2(NUM_CTX) levels deep. ``test-sched`` runs
one and three contexts committed to 25% against flooding neighbours, and all
16 committed with the rate sum at its bound, and checks every window.

The QR account follows the same rules, but its unit of service is a whole
job of up to 1023 cycles, charged when ``i_qr_done`` reports its length, and
a grant can wait for the job in the engine and for one queued ahead of it.
A committed context keeps its share over a run, while a 16,384-cycle window
can be up to two jobs short.

A ceiling lets a context have ``ceil/256`` of the slots plus the two-group
burst of its full bucket and the group in progress. In the QR account it
allows ``ceil/256`` of the engine cycles plus the 2,048 cycles of the full
bucket and one job. The charges that land in a span are its refill plus
the fall of the bucket, which starts at 2,048 at most and never ends below
-1,022. A job still running at the end of the span is not charged yet, but
the bucket still holds its 1,023 cycles then, so the fall is smaller by at
least as much as the job has run. ``test-sched`` checks every span of a run for one
context alone at ceilings of 24 and 76 and for one beside three others at
24, with jobs of 900 to 1,000 cycles.

The committed bucket has the same reservation in the committed tier. There
a second job taken on one token would clip a charge in the same way, and
the context would get engine time that no bucket paid for. With the rate
sum at its bound, that time would be taken from the other committed
contexts. Grants
of the other tiers are not held back, so the committed bucket still stops
at its floor when the context lives on its weighted share, which is what
bounds its debt.

A context is backlogged in the slot account while it is RUNNING or DRAINING
with a group at the ingress head or inside a block (the last group it took
did not end its block), and in the QR account while it is RUNNING with
``i_job_valid`` set. Borrowing matters most for the QR engine. A context
can only ask for a job when one of its two banks is free, so a heavy context
regularly misses a grant, and a refill then would hand every other context a
new quantum while it waits.

A context's offer also drops with every grant, because ``jmd_jobq`` fetches
the next channel block only once the engine has read the last one, and it
stays low for about one job. This is why the QR credit tier serves the
largest deficit. With one job per turn, a context of weight 16 among 15
contexts of weight 1 would get one job in 16 while the others still held
credit. Served by credit, it takes every job it can, which is every other
job, and the light contexts take the jobs in between. For example,
``test-sched`` runs one-vector blocks (one QR job each) at weight 16 against
3 and against 15 contexts of weight 1, and context 0 gets about half of the
jobs, or its QR ceiling where that is lower. The comparison is the same
log2(NUM_CTX)-level tree as in the committed tier, over the deficit.

In that gap the context does not count as backlogged, so a pick then may
refill every deficit instead of letting the others borrow. This costs the
context nothing. A refill sets a positive deficit to one quantum, and a
deficit never holds more than that unless ``WEIGHT`` has been lowered, so the
context keeps its credit. Once its next job is offered it is served ahead of
every context that holds less.

The slot account keeps round robin. There a group can follow its own
context's last one in the next frame, and a context lifted to one slot of
credit by a ``RATE`` write must start a group within one turn of the others.
Served by the largest deficit first, it would wait for every heavier context
to spend down. The context that took a group at phase 0 counts as
backlogged through its speculative pick, and a group that waits for its
bank, its egress space or its a priori LLRs counts as well.

The slot account has a gap of its own, inside a block. When a context's
source sends only a little ahead of the issue, its next group can close a
few cycles after its last one ends. Without a closed group at the ingress
head, the pick in that frame would refill every deficit, the light contexts
would get fresh quanta each time, and a context of weight 16 beside three of
weight 1 would get a quarter of the slots, the same as each of them. We
therefore count a RUNNING or DRAINING context as backlogged while its block
is open, which ``jmd_sched`` reads from its own block position (``pos_r``
not 0). The others then borrow in the gap instead, and the heavy context
keeps its credit. The frame of the gap still goes to another context,
because a frame is never left idle while a group is eligible, so such a
context gets about every other group. ``test-sched`` runs the case with the
source at most 17, 18 and 20 vectors and any number ahead, and checks that
context 0 gets more slots than each context of weight 1. A context that has
ended its block and has no closed group at the ingress head has no work,
and losing its turn then is what deficit round robin intends.

Group issue timing
~~~~~~~~~~~~~~~~~~

A phase counter starts at 0 after reset and divides time into frames. Vectors
issue at phase 0, an even cycle. Eligibility is sampled at phase 1, the slot
account picks at phase 2, and at phase 3 we decide to start the group if its
context still runs and its group is still at the ingress head. The take, the
read and its tag leave from registers at phase 0, and the deficit and buckets
are updated in the same cycle. The vectors after a group's first are decided
at phase 3 as well and read at phase 0.

A context that took a group at phase 0 has no valid ingress head at phase 1,
so we pick it speculatively. At phase 2 we work out its egress words for every
group length, and at phase 3 the real length only selects one. A second pick
without that context stands by, so a speculative pick that finds no group, no
space or a bad length costs no frame. The speculative check relies on the
ingress refill. The ingress fetches the next head on the odd cycle after the
take, so for a take at phase 0 ``i_grp_valid`` is low at phases 1 and 2 and
shows the new head from phase 3, or stays low while no closed group waits.
Were the take at phase 1, the head would only be back at the next phase 1,
and one-vector groups of one context could no longer follow each other in
consecutive frames.

Every output of the issue side comes from a register, with one exception. A
context can leave RUNNING and DRAINING in the cycle its read leaves, on a
reset command or a fault, and ``jmd_ctx`` accepts no issue from a stopped
context. ``o_rd_valid`` is therefore the read register gated by the live
``i_ctx_state`` of the tag's context, and the rest of that group is dropped at
the next phase 3. The take in that cycle still leaves, and the flush that
follows the reset or fault cleans up after it.

Egress reservation
~~~~~~~~~~~~~~~~~~

The reservation leaves from registers. ``o_egr_rsv`` is high for one cycle
at phase 1, the cycle after the take, with ``o_egr_rsv_ctx`` and
``o_egr_rsv_words`` of that group. ``i_egr_words_avail`` goes only into
registers, so no path runs from an input of ``jmd_sched`` to the reservation
outputs or from ``i_egr_words_avail`` to any output. ``jmd_egress`` shows a reservation in
``o_words_avail`` two cycles after it sees it, at phase 3, so the eligibility
sample at phase 1, in the cycle of the reservation, misses it. We therefore
correct that sample for the reservation in flight. The reserving context's
value is lowered by the reserved words, which is exact, and every other
context's value by 16 words for each page the reservation can take
(``ceil(words / 16)``), which is an upper bound on the shared pages it
removes. The correction only matters when a context is short of egress space.
A group still starts at most once per frame and back-to-back one-vector groups
issue in consecutive frames, so the issue rate does not change.

A group runs to its end unless its context leaves RUNNING and DRAINING, in
which case its remaining vectors are dropped at the next frame and the flush
cleans up after them. ``o_ctx_busy[c]`` is high from the cycle after the take
while the group has vectors left, up to the read of its last vector.
``o_bank_drain`` follows the block's last vector by one cycle.

Length check
~~~~~~~~~~~~

The scheduler counts the vectors issued in the current block. A group is not
issued when it would pass ``bank_info_t.len``, or when it carries
``blk_last`` and ends short of it. Instead ``o_len_fault`` is raised once for
the context, after any group of the context still in progress has finished,
and the context issues nothing more until its flush. Only a group whose bank
is READY with the matching sequence number is checked, since the length comes
from the bank. Faults of several contexts leave one per cycle, lowest context
first.

A priori check
~~~~~~~~~~~~~~

The scheduler keeps for each context a claim pointer of ``APR_CNT_W`` bits
and the pointer at which the current flagged block started. Each pick of a
group of a flagged block moves the claim pointer by the group's beats
(``Nt x 2 x b`` for a full group). The block's last group moves it to the
block's start plus ``ceil(N / 16)``, with ``N = L x Nt x 2 x b`` from
``bank_info_t``, and that position is the next flagged block's start. A group
of a flagged block is eligible when ``(i_apr_stored - claim) mod 2^16`` is at
least its beats, and a last group also needs ``i_apr_end_valid`` with
``i_apr_end_llrs`` equal to ``N``. Because the check uses stream positions,
the next group is checked against the beats after those already claimed,
even while the current group is still being read.

``o_apr_fault`` is raised, once for the context and under the rules of the
length check, when the head end is present and differs from ``N``, or when no
end is present and ``(i_apr_stored - start) mod 2^16`` exceeds
``ceil(N / 16)``. Only a block whose bank is READY with the matching sequence
number is checked, since ``N`` comes from the bank. ``o_apr_pop`` leaves with
the take of a flagged block's last group, from registers at phase 0, and
``jmd_apri`` shows the next end from phase 1, in time for the eligibility
sample. The claim pointer moves with the take at phase 0, so the sample
sees it too. For the speculative pick after a take, the beats of the next
group depend on its length, so they are worked out for every length at phase
2 and selected at phase 3, as the egress words are. A
flush sets the claim pointer and the start to 0 together with ``jmd_apri``'s
count. The scheduler asserts that ``(i_apr_stored - claim) mod 2^16`` never
exceeds the beats the context can hold, which would mean the claim ran past
the stored beats.

QR grants
~~~~~~~~~

The QR account picks every cycle among RUNNING contexts with a job whose bank
is FREE or DRAINING. The grant is checked again against the inputs of its
own cycle and leaves from registers a cycle later, so ``jmd_jobq`` and
``jmd_chst`` see it one cycle after the decision. Decisions are at least four
cycles apart, and the context granted last is not requested again for three
cycles. ``i_qr_ready`` falls two cycles after the grant leaves, before the
next decision, and ``jmd_jobq`` and ``jmd_chst`` have shown the grant before
the context is requested again. Because a job is charged only when it
finishes, a context can receive its second job before its first one is
charged. Its deficit repays that debt from its later credit, and its buckets
hold the reservation described under Scheduler shares. The count of
uncharged jobs moves with the registered grant and charge, in the same
cycle as the buckets, so the bucket status a cycle later sees both.
