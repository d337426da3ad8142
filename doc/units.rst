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
a DRAINING or LOADING bank has not been released by the old block.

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
(LOADING to READY). The bank is FREE when DRAINING and every store has been
released. The per-bank ``bank_info_t`` also holds the block sequence number
and length and the mode bound to the block.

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
   output logic [NUM_CTX-1:0] o_ctx_busy         // a group of the context is being issued

A group is eligible when the context is RUNNING or DRAINING, its head group is
valid, the bank of its block (``seq`` mod 2) is READY with a matching
sequence number, and the egress can take the group's words. The scheduler
counts issued blocks per context to know ``seq``. It checks the block length
against ``bank_info_t.len`` and raises ``o_len_fault`` instead of issuing
past it. A QR job is granted when ``i_qr_ready`` is high, no grant was made in
the last three cycles, the context is RUNNING, ``i_job_valid`` is set and the
job's bank is FREE or DRAINING. The grant also sends ``o_bank_load``.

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
   output logic [NUM_CTX-1:0]    o_ctx_busy,       // reads outstanding or a job held
   output logic                  o_fault,
   output logic [CTX_W-1:0]      o_fault_ctx,
   output logic [3:0]            o_fault_cause

Each context has a channel buffer of ``HBUF_BEATS`` beats. As soon as a
descriptor is read, its channel block is fetched into the buffer, and the job
is offered (``o_job_valid``) when the whole block has arrived. The job carries
the mode bound at the descriptor read, the context epoch, its sequence number
(descriptors counted from 0 after enable) and ``bank = seq[0]``. A grant
hands the job to ``jmd_sqrd`` (see below), and the buffer is refilled with the
next block after ``i_hbuf_free``. Buffer beat 0 is the block's first 16
bytes, so the noise variance is in bits 31:0 of beat 0.

jmd_sqrd
--------

.. code-block:: systemverilog

   input  logic                  i_job_start,      // the granted job, one cycle after the grant
   input  qr_job_t               i_job,
   output logic                  o_qr_ready,
   output logic                  o_hbuf_rd,
   output logic [CTX_W-1:0]      o_hbuf_rd_ctx,
   output logic [5:0]            o_hbuf_rd_beat,
   input  logic [AXI_DW-1:0]     i_hbuf_rd_data,
   output logic                  o_hbuf_free,
   output logic [CTX_W-1:0]      o_hbuf_free_ctx,
   output logic                  o_wr_valid,
   input  logic                  i_wr_ready,
   output logic [LVL_W+1:0]      o_wr_store,
   output logic [CTX_W-1:0]      o_wr_ctx,
   output logic                  o_wr_bank,
   output logic                  o_wr_half,        // Q^H half
   output logic [QH_HALF_W-1:0]  o_wr_data,        // widest store entry, low bits used
   output logic                  o_done,
   output logic [CTX_W-1:0]      o_done_ctx,
   output logic                  o_done_bank,
   output logic [9:0]            o_done_cycles,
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

Write data layout per store: ``Q^H`` half as above; a row store entry is
``r_row_t`` packed into the low bits; the soft store entry is ``soft_par_t``.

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
invalid. Latency from ``i_valid`` to ``o_valid`` is at most 8 cycles.

jmd_lvl and jmd_bmrg
--------------------

``jmd_lvl`` has parameter ``STAGE`` (0 to ``NUM_LEVELS-1``) and handles real
row ``NUM_LEVELS - 1 - STAGE``. The pair's outside ports are:

.. code-block:: systemverilog

   // jmd_lvl
   input  logic                  i_valid,
   input  vec_tag_t              i_tag,
   input  logic [NUM_LEVELS-1:0][Z_W-1:0] i_z,
   input  surv_t [K_PER_CYCLE-1:0] i_surv,
   output logic                  o_row_rd,
   output logic [CTX_W-1:0]      o_row_rd_ctx,
   output logic                  o_row_rd_bank,
   output logic                  o_row_rd_last,
   input  r_row_t                i_row_rd_data,
   // ... to jmd_bmrg (internal to the pair)
   // jmd_bmrg
   output logic                  o_valid,
   output vec_tag_t              o_tag,
   output logic [NUM_LEVELS-1:0][Z_W-1:0] o_z,
   output surv_t [K_PER_CYCLE-1:0] o_surv

The pair's latency from ``i_valid`` to ``o_valid`` is 18 cycles or fewer and
the same for every stage and mode. A pass-through stage delays its frame by the same
latency. The survivors out are the list of the search step in
``interface.rst`` with the list size of ``i_tag.k``. Entries at rank ``K`` or
more are invalid.

jmd_soft
--------

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  vec_tag_t              i_tag,
   input  surv_t [K_PER_CYCLE-1:0] i_surv,
   output logic                  o_soft_rd,
   output logic [CTX_W-1:0]      o_soft_rd_ctx,
   output logic                  o_soft_rd_bank,
   output logic                  o_soft_rd_last,
   input  soft_par_t             i_soft_rd_data,
   output logic                  o_valid,
   output soft_vec_t             o_vec

``o_vec.llr[n]`` is LLR ``n`` of the vector in stream order, the rest zero.
Latency at most 8 cycles.

jmd_egress
----------

.. code-block:: systemverilog

   input  logic                  i_valid,
   input  soft_vec_t             i_vec,
   output logic [5:0]            o_words_avail [NUM_CTX],
   input  logic                  i_rsv,
   input  logic [CTX_W-1:0]      i_rsv_ctx,
   input  logic [4:0]            i_rsv_words,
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
   input  logic [7:0]            i_egr_rsv [NUM_CTX],
   input  logic [7:0]            i_egr_ceil [NUM_CTX],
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
cycles. Vectors whose epoch is stale are dropped and their words released.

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
   input  logic [NUM_CTX-1:0]    i_busy_jobq,
   input  logic [NUM_CTX-1:0]    i_busy_sqrd,
   input  logic [NUM_CTX-1:0]    i_busy_sched,
   input  logic [NUM_CTX-1:0]    i_busy_ingress,
   input  logic [NUM_CTX-1:0]    i_busy_egress,
   input  bank_info_t            i_bank_info [NUM_CTX][2],
   input  logic                  i_issue,          // = sched o_rd_valid
   input  logic [CTX_W-1:0]      i_issue_ctx,
   input  logic                  i_retire,         // = soft o_valid
   input  logic [CTX_W-1:0]      i_retire_ctx,
   output ctx_state_e            o_ctx_state [NUM_CTX],
   output logic [EPOCH_W-1:0]    o_ctx_epoch [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_ctx_enable,     // pulse to the units
   output logic [NUM_CTX-1:0]    o_ctx_flush,      // pulse to the units
   output logic [3:0]            o_fault_cause [NUM_CTX],
   output logic [NUM_CTX-1:0]    o_evt_fault,      // pulses to jmd_csr
   output logic [NUM_CTX-1:0]    o_evt_reset_done,
   output logic [NUM_CTX-1:0]    o_evt_drain_done,
   // statistics
   input  logic                  i_stat_drop, i_stat_proto,
   input  logic [CTX_W-1:0]      i_stat_ctx,
   input  logic                  i_stat_vec,
   input  logic [CTX_W-1:0]      i_stat_vec_ctx,
   input  logic                  i_stat_blk,
   input  logic [CTX_W-1:0]      i_stat_blk_ctx,
   input  logic                  i_stat_qr,
   input  logic [CTX_W-1:0]      i_stat_qr_ctx,
   input  logic [NUM_CTX-1:0]    i_stat_clr,
   output logic [31:0]           o_stat [NUM_CTX][5]  // VEC, BLK, DROP, PROTO, QR

A reset or drain completion raises ``o_ctx_flush`` for one cycle and then
waits until ``i_busy_ingress`` and ``i_busy_egress`` fall before it reports
completion.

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
   output logic                  o_quiesce,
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
   // contexts
   output logic [NUM_CTX-1:0]    o_cmd_enable,
   output logic [NUM_CTX-1:0]    o_cmd_drain,
   output logic [NUM_CTX-1:0]    o_cmd_reset,
   input  ctx_state_e            i_ctx_state [NUM_CTX],
   input  logic [EPOCH_W-1:0]    i_ctx_epoch [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_ctx_flush,      // ring indices and pending cleared
   input  logic [3:0]            i_fault_cause [NUM_CTX],
   input  logic [NUM_CTX-1:0]    i_evt_fault,
   input  logic [NUM_CTX-1:0]    i_evt_reset_done,
   input  logic [NUM_CTX-1:0]    i_evt_drain_done,
   input  logic [31:0]           i_stat [NUM_CTX][5],
   output logic [NUM_CTX-1:0]    o_stat_clr

Latency budget
--------------

================================ ======
step                             cycles
================================ ======
issue to sample word (ingress)   4
rotation                         8
level stage, each of NUM_LEVELS  18
soft output                      8
egress write to first beat       6
================================ ======
