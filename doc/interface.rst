Juvisy-MUD interface specification
==================================

Juvisy-MUD detects up to ``NT_MAX`` co-channel QAM streams received on up to
``NR_MAX`` feeds. Samples arrive on an AXI4-Stream, channel matrices and
descriptors are read from memory through an AXI4 read master, and max-log LLRs
leave on a second AXI4-Stream. A block can be detected again with a priori
LLRs from the channel decoder, which arrive on a third AXI4-Stream, so the
detector can take part in iterative detection and decoding. Sixteen contexts
share one instance. Each context has its own descriptor ring, configuration,
buffer space and credits, and nothing one context does can stall another.

This document is everything that is visible at the ports and registers. It is
written so that the reference model and the tests can be built from it
without reading the RTL. Internal interfaces are in ``units.rst``.

Build parameters
----------------

The block is one fixed build. The reduced build (``+define+JMD_REDUCED``) is
the same RTL with smaller parameters and is used for layout.

============== ========== =============
parameter      full build reduced build
============== ========== =============
NUM_CTX        16         4
NR_MAX         16         8
NT_MAX         8          4
K_MAX          16         8
NUM_LEVELS     16         8
sample words   2048       512
egress words   1024       1024
a priori words 2048       512
============== ========== =============

The capabilities register reports these values.

Clock and reset
---------------

There is one clock (``i_clk``, 400 MHz) and one synchronous active-low reset
(``i_rst_n``). While ``i_rst_n`` is low every port refuses transfers:
``o_smp_tready``, ``o_m_arvalid``, ``o_m_rready``, ``o_s_awready``,
``o_s_wready``, ``o_s_arready``, ``o_s_bvalid``, ``o_s_rvalid``,
``o_llr_tvalid``, ``o_scr_valid``, ``o_lab_valid``, ``o_apr_tready``,
``o_acr_valid``, ``o_irq`` and ``o_active`` are low. The ready outputs rise
in the first cycle in which ``i_rst_n`` is high, so a transfer offered in
that cycle is accepted. ``o_active`` is a register that rises one cycle
later.

A global reset returns every register to its reset value, every context to
DISABLED, and forgets all sample, a priori and LLR credits. The neighbours
must follow ``o_active``:

* The channelizer treats ``o_active`` low as a clear of every context's sample
  credits.
* Each LLR sink treats ``o_active`` low as an abort of its open block and as a
  return of all credits it had granted, and grants its credits afresh once
  ``o_active`` is high again.
* The decoder treats ``o_active`` low as a clear of every context's a priori
  credits and as the end of every a priori block it has sent, complete or
  not. The block keeps no a priori LLRs across the reset.
* Read data for reads issued before a global reset would be taken as data for
  new reads with the same ID. Software therefore sets ``CTRL.QUIESCE`` and
  waits for ``STATUS.QUIESCED`` before it asserts the global reset, unless the
  memory interconnect is reset at the same time.
* The register master must have no access outstanding when ``i_rst_n`` falls,
  or be reset with the block. The reset loses an address or write data already
  accepted and any response not yet taken, so a master that runs on can wait
  for a ``BVALID`` or ``RVALID`` that never comes, or have its next address
  paired with the data of an earlier write.

The context reset (``CTX_CMD.RESET``) is described under `Contexts`_.

Sample stream
-------------

=============== ===== === ===================================================
port            width dir meaning
=============== ===== === ===================================================
i_smp_tvalid    1     in  beat valid
o_smp_tready    1     out high in every cycle outside the global reset
i_smp_tdata     256   in  eight feeds, 32 bits each
i_smp_tdest     CTX_W in  context
i_smp_tuser     2     in  bit 0 first vector of a block, bit 1 first beat of a vector
i_smp_tlast     1     in  last beat of a block
=============== ===== === ===================================================

A received vector is two consecutive beats in every build. The first beat
(``TUSER[1]`` high) carries feeds 0 to 7 and the second (``TUSER[1]`` low)
feeds 8 to 15. Feed ``f`` of a beat occupies bits ``32(f mod 8)+31`` down to
``32(f mod 8)``, with I in the low 16 bits and Q in the high 16 bits, both
signed with the least significant bit worth 2^-11. Feeds at or above the
context's ``Nr`` are ignored, and so is the whole second beat when NR_MAX is 8.
``TUSER[0]`` is sampled on the first beat and ``TLAST`` on the second.

Protocol rules, applied per beat in arrival order:

* A beat with ``TUSER[1]`` low that does not follow a first beat is dropped
  and counts a protocol error in the context named by its own ``TDEST``.
* A second beat whose ``TDEST`` differs from the first beat's, or a new first
  beat while a second beat is expected, drops the partial vector and counts
  one protocol error in the context of the first beat. A second beat with the
  wrong ``TDEST`` is dropped with it and counts nothing in its own context,
  while a new first beat starts a new vector.
* A stored vector whose ``TUSER[0]`` disagrees with the block state (set
  inside an open block, or clear on the first vector after a block end or
  after enable) counts a protocol error. The vector is kept, and block
  boundaries follow ``TLAST`` alone. The ``TLAST`` of a complete vector that
  is dropped for lack of credit moves the block state too, while its
  ``TUSER[0]`` is not checked.

A vector is stored if its context is RUNNING or DRAINING and holds at least
one sample credit when the first beat is accepted, and the credit is consumed
in that cycle. Otherwise both beats are dropped and counted as one drop
(``STAT_DROP``). When a protocol error drops a partial vector that took a
credit, the credit is given back to the context of its first beat. A vector
whose context completes a reset or a drain between its two beats is dropped
and counts in that context's ``STAT_DROP``. Its credit is not given back,
because the clear has already taken it.

Stored vectors are issued in groups of up to 16 vectors of one block. A group
closes at its 16th vector or at the end of its block. A full group that does
not end its block is issued only once the context's next vector is stored, or
once the ``TLAST`` of a dropped vector ends the block at that group. We hold
it because a dropped ``TLAST`` can still make it the block's last group. A
channelizer that pauses inside a block can therefore leave 16 of its vectors
waiting for the next one, and the reserve always has a credit for that vector
once the groups ahead of it have been read out.

Sample credits
~~~~~~~~~~~~~~

One credit is one vector, and sample space is held in pages of 16 vectors.
Credits are returned on a sideband.

=============== ======== === ==============================================
port            width    dir meaning
=============== ======== === ==============================================
o_scr_valid     1        out one credit message this cycle
o_scr_ctx       CTX_W    out context
o_scr_count     8        out credits granted (1 to 255), 0 when clearing
o_scr_clear     1        out with ``o_scr_valid``: the context's credits are cleared
=============== ======== === ==============================================

When a context is enabled it is granted its reserve of 4 pages (64 credits).
A context whose unspent credit falls below one page is granted a shared page
when it holds fewer shared pages than its ceiling (``SMP_CEIL``) and a shared
page is free. The unspent credit can only fall that low after the reserve has
been sent, so a shared page never arrives in the same message as the reserve.
Pages freed after read-out refill the context's reserve first and are
credited back, and the others return to the shared pool. Credits that fall
due for a context while an earlier grant for it is still waiting to be sent
are added to that grant, so one message can carry, for example, a freed page
together with the credit of a broken vector (17). The sum of a context's
unspent credits and buffered vectors never exceeds the space it holds, so a
channelizer that sends only with credit never loses a vector. The exact cycle
of a credit message is free. The block counts a credit before its message
leaves, so a first beat sent in the cycle of the message or later finds it.
At a context reset or at the end of a drain the block sends a clear for that
context, and no further credit for it until it is enabled again.

Credits come back by whole pages, once all 16 vectors of a page have been read
out, so the page that is being filled keeps the credits of the vectors stored
in it. Once every stored vector of a context has been read out, its unspent
credit is its reserve less the vectors in that page, which is 49 to 64
credits. For example, a context that has stored 84 vectors since its enable
holds 60.

AXI4 read master
----------------

=============== ====== === ============================================
port            width  dir meaning
=============== ====== === ============================================
o_m_arvalid     1      out
i_m_arready     1      in
o_m_araddr      40     out byte address
o_m_arid        3      out tracker index
o_m_arlen       8      out beats minus one
o_m_arsize      3      out always 4 (16 bytes)
o_m_arburst     2      out always INCR
i_m_rvalid      1      in
o_m_rready      1      out high outside reset
i_m_rdata       128    in
i_m_rid         3      in
i_m_rresp       2      in  OKAY, EXOKAY, SLVERR or DECERR
i_m_rlast       1      in
=============== ====== === ============================================

The master only reads and has no write channels. It keeps eight trackers,
one for each outstanding read, and uses the tracker index as ``ARID``, so each
ID is used by one read at a time. Responses may return in any order and read
data may interleave across IDs. As AXI requires, the slave returns read data
only for an ID whose read it has accepted and not yet ended. A burst never
crosses a 4 KB boundary and is split there. Every address is a multiple of 16.

The master takes at most one read per cycle into a queue of two in front of
the AR channel. A read is presented on ``ARVALID`` from the cycle after it is
taken, or from the cycle after the read ahead of it has been accepted, and
stays presented until the slave accepts it. While ``ARREADY`` is held high the
queue never holds more than one read, so each read is taken in the cycle
before its AR handshake.

At most ``AXI_LIMIT`` reads are outstanding for one context. A read counts
from the cycle it is taken up to and including the cycle after its ``RLAST``
beat is accepted, and the master takes a read only while its context's count
is below the limit in force in that cycle. For example, a context at its limit
whose read ends with an ``RLAST`` beat accepted in cycle t can have its next
read taken in cycle t+2. A new limit is in force from the cycle in which its
write takes effect (see `AXI4-Lite registers`_), so with ``ARREADY`` held high
every AR handshake from the next cycle on is of a read taken under the new
limit. Reads taken before then stay in the queue and are presented as usual.
A limit lowered below the reads in flight stops the context's new reads, the
reads in flight complete normally, and the context's next read is taken once
its count has fallen below the new limit.

One context never has more than three reads counted at once. It fetches one
channel block at a time, which is one read or two where the block crosses a
4 KB boundary. The descriptor of that block is one of the two whose QR job has
not started (see `Descriptor ring`_), so at most one more descriptor read can
be outstanding beside it, and without a channel block in flight at most two
descriptor reads are. An ``AXI_LIMIT`` of 4 to 8 therefore never holds a read
back.

An SLVERR or DECERR on any beat of a read faults the read's context
(``FAULT.AXI_ERR``), and no other context is affected. The rest of that burst
is accepted and discarded. If the error beat is accepted in cycle t, the
master takes no read of the context after cycle t+2, which is before
``CTX_STATE`` shows FAULTED. A read taken up to then is never withdrawn. It
stays presented until the slave accepts it, as AXI requires, and its data is
accepted and discarded like that of the context's other reads in flight.

Descriptor ring
~~~~~~~~~~~~~~~

Each context has a ring of ``2^RING_SIZE`` descriptors of 16 bytes at
``RING_BASE`` (a multiple of 16). Indices are 16-bit counters that wrap, and
descriptor ``n`` is at ``RING_BASE + 16 (n mod 2^RING_SIZE)``. Software writes
descriptors and then the new producer index to ``RING_PROD``. The block reads
descriptors in order and advances ``RING_CONS`` as each descriptor has been
read, so its slot may be reused. A context holds at most two descriptors
whose QR job has not started, and a descriptor leaves that count when the
QR engine takes its job. Blocks in the QR engine and in the two channel-state
banks are not in that count, so ``RING_CONS`` can run several descriptors
ahead of the oldest block whose LLRs have not all left.

========= ==============================================================
bits      field
========= ==============================================================
39:0      channel block byte address, a multiple of 16
63:40     must be 0
79:64     block length in vectors, 1 to 65535
80        A PRIORI: the block takes a priori LLRs (see `A priori stream`_)
127:81    must be 0
========= ==============================================================

A descriptor with length 0, an unaligned address or a nonzero reserved field
faults the context (``FAULT.DESC_ERR``), and ``RING_CONS`` stays at that
descriptor's index. Descriptors are read one per AXI read, and none are read
while the context is DRAINING. Descriptors read before a ``DRAIN`` are still
checked in ring order while DRAINING, although their blocks are not
processed. ``RING_CONS`` moves past them, a pending configuration bound to
one of them comes into force, and a bad one faults the context with
``FAULT.DESC_ERR``. The drain does not complete until they have all been
checked, in whatever order their reads return, so a bad one faults the
context without a sample-credit clear, an LLR abort or ``EVENT.DRAIN_DONE``
from the drain. A producer index more than
``2^RING_SIZE`` ahead of ``RING_CONS`` faults it with ``FAULT.RING_ERR``.
Such an index written while the context is DISABLED faults it just after
``ENABLE``, before any descriptor is read.

Channel block
~~~~~~~~~~~~~

The channel block holds the noise variance and ``H`` for one coherence block,
sized by the context's mode bound to that descriptor. Its length is
``16 + 4 Nr Nt`` bytes rounded up to a multiple of 16.

=============== ================================================================
byte offset     content
=============== ================================================================
0               noise variance, 32-bit unsigned, LSB 2^-22
4 to 15         ignored
16 + 4(j Nr+i)  ``H[i][j]`` (feed ``i``, stream ``j``): I in bits 15:0, Q in 31:16
=============== ================================================================

``H`` is given for symbols of unit average energy in the same units as the
samples (LSB 2^-11), so ``y = H x + n`` with ``E|x|^2 = 1``. Bytes are little
endian.

The stream's block length must equal the descriptor's. A mismatch faults the
context (``FAULT.LEN_ERR``) before any vector beyond the descriptor's length
is issued, or when the stream's block ends short. Only stored vectors count
toward the stream's block length, so a block that loses a vector to a drop
ends short. A block whose every vector is dropped has length 0, which is a
mismatch too. It faults the context once the groups ahead of it have been
issued and its channel is ready.

LLR stream
----------

=============== ====== === =====================================================
port            width  dir meaning
=============== ====== === =====================================================
o_llr_tvalid    1      out
i_llr_tready    1      in
o_llr_tdata     128    out sixteen 8-bit LLRs, LLR ``n`` of the beat in bits 8n+7:8n
o_llr_tkeep     16     out all ones except on a block's partial last beat
o_llr_tlast     1      out last beat of a block
o_llr_tid       CTX_W  out context
=============== ====== === =====================================================

Each context's LLRs leave in vector order. A vector contributes
``Nt x 2 x b`` LLRs (``b`` = 1, 2 or 3 bits per real dimension for QPSK, 16QAM
and 64QAM), stream 0 to ``Nt-1`` in user order. Within a stream come the bits
of the in-phase dimension, most significant first, then those of the
quadrature dimension. A block's LLRs are packed into beats without gaps. The
last beat of a block carries ``TLAST`` and, where it is partial, ``TKEEP``
covers the low bytes that hold LLRs. Bytes outside ``TKEEP`` are zero.

Beats of different contexts may interleave, but the beats of one context stay
in order. An LLR is signed, from -127 to 127 (-128 never appears). A positive
LLR means the bit is more likely 0.

LLR credits and abort
~~~~~~~~~~~~~~~~~~~~~

=============== ====== === ===============================================
port            width  dir meaning
=============== ====== === ===============================================
i_lcr_valid     1      in  credit message
i_lcr_ctx       CTX_W  in  context
i_lcr_count     8      in  beats granted
o_lab_valid     1      out abort of the context's open block
o_lab_ctx       CTX_W  out context
=============== ====== === ===============================================

One credit is one beat. A context sends a beat only with a credit, and a
context that holds a single credit sends its next beat without waiting for a
second one, so a sink may grant one beat at a time and wait for it. Beats of
other contexts can pass between any two beats of a context, so a context that
receives its credits one at a time does not hold back the others. The count
per context is 16 bits, and a sink must not grant more than 65535 beats
ahead. A credit counts from the cycle after its ``i_lcr`` message, so the
beat in the cycle of the message is never sent on it. A context reset keeps
the credit count. Credits are counted in every context state, DISABLED
included, and a message with a count of 0 grants nothing.

When a context reset or a drain completes, after the context's last beat has
been accepted, the block sends one abort for that context. A drain completes
only after every beat of its blocks has left, so it waits for the credits
those beats need. A reset can cut the open block after any beat. The beats
that do leave are the first beats of the block in order and without a gap,
and no beat of the context leaves after the abort until the context is enabled
again. No credit is spent on a discarded beat. The sink discards any block it
has opened for the context, since that block will never end, and returns
credits for the discarded beats as it normally would.

A priori stream
---------------

=============== ====== === ===========================================================
port            width  dir meaning
=============== ====== === ===========================================================
i_apr_tvalid    1      in  beat valid
o_apr_tready    1      out high in every cycle outside the global reset
i_apr_tdata     128    in  sixteen 8-bit a priori LLRs, LLR ``n`` of the beat in bits 8n+7:8n
i_apr_tkeep     16     in  read on a ``TLAST`` beat only: ones from bit 0 cover its LLRs
i_apr_tdest     CTX_W  in  context
i_apr_tlast     1      in  last beat of a block's a priori LLRs
=============== ====== === ===========================================================

The decoder sends the a priori LLRs of a block in the order and packing of
the LLR stream. A vector has ``Nt x 2 x b`` of them, stream 0 to ``Nt-1`` in
user order, and within a stream the in-phase bits, most significant first,
then the quadrature bits. A block's LLRs are packed into beats without gaps,
and its last beat carries ``TLAST``. An a priori LLR is signed, in the units
of the output LLRs (natural-log units times ``LLR_SCALE``), and positive when
the bit is more likely 0. A value of -128 is read as -127. On a ``TLAST``
beat, ``TKEEP`` has ones from bit 0 up, one for each byte that holds an LLR,
and the other bytes are ignored. On every other beat all sixteen bytes are
LLRs and ``TKEEP`` is not looked at.

Beats of different contexts may interleave freely, and each context's beats
are taken in order. A beat is stored if its context is RUNNING or DRAINING
and holds at least one a priori credit when the beat is accepted, and the
credit is consumed in that cycle. Otherwise the beat is dropped and counted in
the context's ``STAT_APR_DROP``. A dropped beat belongs to no block, so a block
that loses a beat ends short, and a dropped ``TLAST`` beat ends no block. The
stored beats before it then run on into the next block.

Pairing and length
~~~~~~~~~~~~~~~~~~

A block whose descriptor has A PRIORI set is a flagged block. The flagged
blocks of a context pair in order with the a priori blocks that the decoder
sends for that context, so the first flagged block after ``ENABLE`` takes the
first a priori block, and so on. Blocks without the flag read no a priori
LLRs, do not pair, and are detected as if every a priori LLR were 0, which
gives exactly the LLRs of a block detected without this input. Flagged and
unflagged blocks can be mixed in one context, and the mode can change between
them, since each block uses the mode bound to its descriptor.

A flagged block of ``L`` vectors in a mode with ``Nt`` streams and ``b`` bits
per real dimension (1, 2 or 3 for QPSK, 16QAM and 64QAM) needs
``N = L x Nt x 2 x b`` LLRs, which take ``ceil(N / 16)`` beats. Vector ``v``
of the block uses LLRs ``v x Nt x 2 x b`` up to ``(v + 1) x Nt x 2 x b - 1``
of the block's LLRs. A full group of 16 vectors is exactly ``Nt x 2 x b``
beats, so only the last group of a block can end inside a beat. The length of
an a priori block is ``16 (B - 1) + k`` LLRs, where ``B`` is the number of its
stored beats and ``k`` the number of ones in the ``TKEEP`` of its ``TLAST``
beat. A ``TKEEP`` of zero counts as 16, so every stored beat is counted.

=============== ======= ===== ===== ==========================
mode            vectors LLRs  beats ``TKEEP`` of the last beat
=============== ======= ===== ===== ==========================
Nt 3, QPSK      100     600   38    0x00FF (8 LLRs)
Nt 3, QPSK      101     606   38    0x3FFF (14 LLRs)
Nt 2, QPSK      1       4     1     0x000F
Nt 2, 16QAM     50      400   25    0xFFFF
Nt 8, 64QAM     16      768   48    0xFFFF
=============== ======= ===== ===== ==========================

A group of a flagged block is issued only once all of its a priori LLRs are
stored, and the block's last group only once its a priori block has ended
with exactly ``N`` LLRs. A decoder that withholds a priori LLRs or credits
therefore holds back its own context alone, and the other contexts keep
their rate.

An a priori block of the wrong length faults the context with
``FAULT.APRI_ERR``. The length is checked once the flagged block comes up for
issue, that is, once the groups ahead of it have been issued and its channel
is ready, as for ``FAULT.LEN_ERR``:

* An a priori block that has already ended with a length other than ``N``
  faults the context then. One that ends later with a wrong length faults it
  before the block's next group is issued.
* An a priori block that has not ended faults the context as soon as more
  than ``ceil(N / 16)`` of its beats are stored.

With the issue rule above, no vector is issued beyond the a priori LLRs
received, and a block whose a priori block ends short faults the context when
that end arrives or when the block comes up for issue, whichever is later.
Only stored beats count, so an a priori block that loses a beat to a drop is
short by 16 LLRs or more and faults the context.

A context keeps the ends of at most four a priori blocks. An end is kept
from the cycle in which the block's ``TLAST`` beat is stored until the last
group of the flagged block it pairs with is issued. The decoder can therefore
send at most four complete a priori blocks ahead of detection, counting the
one of the block being issued, and the ``TLAST`` beat of a fifth faults the
context with ``FAULT.APRI_ERR``.

A priori credits
~~~~~~~~~~~~~~~~

=============== ======== === ==============================================
port            width    dir meaning
=============== ======== === ==============================================
o_acr_valid     1        out one a priori credit message this cycle
o_acr_ctx       CTX_W    out context
o_acr_count     8        out credits granted (1 to 255), 0 when clearing
o_acr_clear     1        out with ``o_acr_valid``: the context's a priori credits are cleared
=============== ======== === ==============================================

One credit is one beat, and a priori space is held in pages of 32 beats. The
credits follow the rules of the sample credits. When a context is enabled it
is granted its reserve of 6 pages (192 credits). A context whose unspent
credit falls below one page (32 credits) is granted a shared page when it
holds fewer shared a priori pages than its ceiling (``APR_CEIL``) and a
shared page is free. Pages freed after read-out refill the context's reserve
first and are credited back, and the others return to the shared pool.
Credits that fall due for a context while an earlier grant for it is still
waiting to be sent are added to that grant. The sum of a context's unspent
credits and stored beats never exceeds the space it holds, so a decoder that
sends only with credit never loses a beat. The exact cycle of a credit
message is free. As for samples, the block counts a credit before its message
leaves, so a beat sent in the cycle of the message or later finds it. At a
context reset or at the end of a drain the block sends a clear for that
context, and no further a priori credit for it until it is enabled again.

A beat is read out when the vector that uses its last LLR is issued, and
the last beat of a block when the block's last vector is issued. A page
returns once all 32 of its beats have been read out, long before the
vectors' LLRs leave the block. Once every stored beat of a context has been
read out, its unspent credit is its reserve less the beats in its open page,
which is 161 to 192 credits. For example, a context that has stored 100
beats since its enable holds 188.

A context flagged at Nt 8, 64QAM and issued one vector a frame uses 0.75
beats a cycle. On its reserve alone it keeps that rate only while its
decoder answers freed pages quickly. Of the 192 beats, one group (48 beats)
is being read out and the next group must be stored ahead so that it can
issue as the current one ends, which leaves 96 beats, or 128 cycles at 0.75
beats a cycle. The credits of a page must therefore come back as stored beats
within about 130 cycles of the read-out of its last beat, counting the credit
message, the decoder's own delay and the beats' transit. Each shared page
adds 32 beats, about 43 cycles, to that round trip.

AXI4-Lite registers
-------------------

=============== ====== === =====================
port            width  dir
=============== ====== === =====================
i_s_awvalid     1      in
o_s_awready     1      out
i_s_awaddr      12     in
i_s_wvalid      1      in
o_s_wready      1      out
i_s_wdata       32     in
i_s_wstrb       4      in
o_s_bvalid      1      out
i_s_bready      1      in
o_s_bresp       2      out
i_s_arvalid     1      in
o_s_arready     1      out
i_s_araddr      12     in
o_s_rvalid      1      out
i_s_rready      1      in
o_s_rdata       32     out
o_s_rresp       2      out
o_irq           1      out
o_active        1      out
=============== ====== === =====================

The slave performs one write and one read at a time. A write needs both its
address and data, in either order. Responses are always OKAY. Reads of
unmapped addresses return 0, and writes to them or to read-only fields are
ignored. Byte strobes are honoured only as a whole, so a write with ``WSTRB``
other than ``4'hF`` is ignored. Bits outside a register's fields read 0 and
ignore writes, and write-only registers read 0. The two low address bits are
not decoded, so an access off a word boundary reaches the register that holds
the addressed byte (a read of 0x002 returns ``ID``). The unmapped addresses
are the global offsets 0x018 to 0x0FF, the context offsets 0x78 to 0x7C, and
every address from ``0x100 + 0x80 NUM_CTX`` up (0x900 in the full build and
0x300 in the reduced build). A write is performed in the cycle after the later
of its address and data has been accepted, or, if the previous write's
response has not been taken by then, in the cycle after that response is
taken. It takes effect from the cycle after it is performed, which
is the first cycle in which its ``BVALID`` is high. The address and data of
the next write can be accepted while a response waits. A read returns
the registers as they are in the cycle after its address has been accepted. A
read and a write accepted in the same cycle therefore meet in one cycle, and
the read returns the value before the write.

Global registers
~~~~~~~~~~~~~~~~

======= ============ ==== ========================================================
offset  name         type fields
======= ============ ==== ========================================================
0x000   ID           RO   0x4A4D4401
0x004   CAPS         RO   [4:0] NUM_CTX, [12:8] NR_MAX, [19:16] NT_MAX, [28:24] K_MAX, [31] APRI
0x008   CTRL         RW   [0] QUIESCE: no new AXI reads are issued
0x00C   STATUS       RO   [0] QUIESCED: QUIESCE set and no read outstanding
0x010   IRQ_STATUS   RO   bit c: context c has an enabled event set
0x014   POOLS        RO   [7:0] sample pages, [15:8] free a priori pages, [23:16] egress pages
======= ============ ==== ========================================================

``CTRL.QUIESCE`` stops the read master from taking new reads from the cycle
in which the write that sets it takes effect. Reads taken before then stay in
the queue and are presented as usual, as for ``AXI_LIMIT``, so with
``ARREADY`` held low one of them can reach its AR handshake later.
``STATUS.QUIESCED`` reads 1 from the first cycle in which ``QUIESCE`` is in
effect and no read is outstanding, with a read counted as for ``AXI_LIMIT``.

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set.

Context registers
~~~~~~~~~~~~~~~~~

Context ``c`` has its registers at ``0x100 + 0x80 c``. Fields marked "while
disabled" are written only while the context is DISABLED, and a write to them
in any other state is ignored.

======= ============= ==== =============================================================
offset  name          type fields
======= ============= ==== =============================================================
0x00    CFG           RW   shadow: [4:0] NR, [11:8] NT, [13:12] MOD, [17:16] K, [31:24] LLR_SCALE
0x04    CFG_CLAMP     RW   shadow: [6:0] CLAMP
0x08    CFG_COMMIT    WO   write 1 to bit 0 to commit the shadow
0x0C    CFG_STATUS    RO   [0] PENDING, [31:16] PENDING_IDX
0x10    CFG_ACTIVE    RO   the configuration in force, CFG layout
0x14    CFG_ACT_CLMP  RO   clamp in force
0x18    WEIGHT        RW   [4:0] weight 1 to 16 (default 1)
0x1C    RATE          RW   [7:0] committed share, [23:16] ceiling share, in 1/256 of slots (see `Shares`_)
0x20    SMP_CEIL      RW   while disabled: [7:0] shared sample pages (default: half the shared pool)
0x24    EGR_RSV       RW   while disabled: [7:0] reserve pages (default 3), [23:16] shared ceiling pages (default half the shared pool)
0x28    RING_BASE_LO  RW   while disabled: [31:4] of the ring base
0x2C    RING_BASE_HI  RW   while disabled: [7:0] bits 39:32 of the ring base
0x30    RING_SIZE     RW   while disabled: [3:0] log2 of the entry count, 1 to 12 (default 4)
0x34    RING_PROD     RW   [15:0] producer index (doorbell)
0x38    RING_CONS     RO   [15:0] consumer index
0x3C    AXI_LIMIT     RW   [3:0] outstanding reads, 1 to 8 (default 2)
0x40    CTX_CMD       WO   [0] ENABLE, [1] DRAIN, [2] RESET
0x44    CTX_STATE     RO   [2:0] state, [11:8] epoch
0x48    FAULT         RO   [0] AXI_ERR, [1] DESC_ERR, [2] RING_ERR, [3] LEN_ERR, [4] APRI_ERR
0x4C    EVENT         W1C  [0] FAULT, [1] RESET_DONE, [2] DRAIN_DONE, [3] CFG_ERR, [4] CFG_BUSY, [5] RSV_ERR, [6] RATE_ERR
0x50    EVENT_EN      RW   enables of the EVENT bits
0x54    STAT_VEC      RO   vectors detected
0x58    STAT_BLK      RO   blocks whose last LLR beat has left
0x5C    STAT_DROP     RO   vectors dropped for lack of credit
0x60    STAT_PROTO    RO   sample protocol errors
0x64    STAT_QR       RO   QR jobs completed
0x68    STAT_CLR      WO   write 1 to bit 0 to clear the context's statistics
0x6C    APR_CEIL      RW   while disabled: [7:0] shared a priori pages (default half the shared pool)
0x70    STAT_APR_DROP RO   a priori beats dropped
0x74    STAT_APR_LEN  RO   a priori length errors
======= ============= ==== =============================================================

Reset values: CFG and CFG_ACTIVE are NR 4, NT 2, QPSK, K 4, LLR_SCALE 16,
and CLAMP is 127. The default ``SMP_CEIL`` is 32 pages (8 in the reduced
build), the default egress ceiling is 8 pages (26 in the reduced build) and
the default ``APR_CEIL`` is 16 pages (4 in the reduced build).
Everything not listed with a default is 0. A write of ``WEIGHT``,
``RING_SIZE`` or ``AXI_LIMIT`` outside the range given in the table is
ignored.
``PENDING_IDX`` reads 0 while ``PENDING`` is 0. ``POOLS[7:0]`` is the number
of shared sample pages and ``POOLS[23:16]`` the egress pages that no reserve
holds. ``POOLS[15:8]`` is the number of shared a priori pages that no context
holds at the moment, 32 (8 in the reduced build) when none is held.
``CAPS.APRI`` is 1 in both builds. ``SMP_CEIL``, ``APR_CEIL`` and the ceiling
of ``EGR_RSV`` take any value from 0 to 255, and a ceiling above the shared
pool is limited by the shared pages that are free.

The statistics count in every context state, so a vector sent to a DISABLED
context counts in its ``STAT_DROP`` and an a priori beat sent to it in its
``STAT_APR_DROP``. ``STAT_APR_DROP`` counts every a priori beat that is not
stored. ``STAT_APR_LEN`` counts each cause of ``FAULT.APRI_ERR``, a length
mismatch or a fifth block end, so two causes in one cycle count two. A counter wraps from 2^32 - 1 to 0.
``STAT_BLK`` counts a block from the third cycle after the one in which its
``TLAST`` beat is accepted, so a read whose address is accepted two cycles
after that beat or later returns it.
A QR job that a reset discards is not counted, so ``STAT_QR`` counts only
jobs of the epoch in force when they complete. ``STAT_VEC`` counts a vector
from the third cycle after the one in which its LLRs are accepted into the
egress buffer. The buffer accepts the LLRs of a vector whose epoch was in
force in the cycle before, so a vector accepted in the first cycle in which a
``RESET`` is in effect still counts, and a vector counts even when a reset
later discards its LLRs before they leave. A vector can therefore appear in
``STAT_VEC`` after a ``RESET`` has taken effect. For example, a read of
``STAT_VEC`` accepted together with the ``RESET`` write returns the count
it holds once the reset has completed, or one less.

The mode fields are ``NR`` 4 to NR_MAX, ``NT`` 2 to min(NT_MAX, NR), ``MOD``
0 (QPSK), 1 (16QAM) or 2 (64QAM), ``K`` 0, 1 or 2 for 4, 8 or 16 (at most
K_MAX), and ``LLR_SCALE``, an unsigned factor with four fractional bits
applied to LLRs in natural-log units. ``CLAMP`` is the LLR magnitude given to
a bit that has no counter-hypothesis. The shadow keeps every value written to
its fields, in range or not, and reads it back as written. Only the commit
checks it.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

Writing ``CFG_COMMIT`` checks the shadow. It is rejected, with ``EVENT.CFG_ERR``
set and nothing changed, when a mode field is out of range or the context's
egress reserve is smaller than the minimum for the new mode (see `Egress
space`_). A valid commit becomes pending with ``PENDING_IDX`` equal to the
current ``RING_PROD``, and applies to descriptor ``PENDING_IDX`` and all later
ones. When the block reads that descriptor, the pending configuration comes
into force (``CFG_ACTIVE``) and ``PENDING`` clears. A descriptor counts as
read once ``RING_CONS`` has moved past it, and ``RING_CONS`` moves only while
the context is RUNNING or DRAINING. A pending configuration whose descriptor
``RING_CONS`` has not passed when a ``RESET`` takes effect therefore never
comes into force and is cleared when the reset completes. A second valid
commit while one is pending replaces it if ``RING_PROD`` still equals
``PENDING_IDX`` (no descriptor has been posted since), and is otherwise
rejected with ``EVENT.CFG_BUSY`` set. Software that posts a descriptor after a
commit waits for ``PENDING`` to clear before it commits again. A commit while
the context is DISABLED with no descriptor outstanding (``RING_PROD`` equal
to ``RING_CONS``) takes effect at once and drops any pending configuration.

Contexts
~~~~~~~~

======= ======================================================================
state   meaning
======= ======================================================================
0       DISABLED: nothing runs, configuration registers may be written
1       RUNNING: descriptors are read and blocks processed
2       DRAINING: blocks whose QR has started finish, nothing new starts
3       RESETTING: work in flight completes and is discarded
4       FAULTED: stopped after an error until software resets the context
======= ======================================================================

``ENABLE`` moves DISABLED to RUNNING and grants the sample and a priori
reserves. ``DRAIN`` moves RUNNING to DRAINING. The drain completes when every
block whose QR was started has left the LLR stream, no AXI read of the
context is outstanding and every descriptor read before the ``DRAIN`` has
been checked.
``RESET`` moves any state to RESETTING and
increments the epoch, so work in flight is discarded. A ``RESET`` while
RESETTING increments the epoch again but does not restart the reset, and one
written in the reset's last RESETTING cycle keeps the context RESETTING for
one more cycle. A ``CTX_CMD`` write with ``RESET`` and another command set
acts as ``RESET`` alone. With ``ENABLE`` and ``DRAIN`` both set, each is
judged against the state, so the write enables a DISABLED context and drains
a RUNNING one. A reset completes when
nothing of the context remains in the AXI trackers, the QR engine or the
pipeline. At the completion of a drain or a reset the block first frees the
context's sample, a priori and egress space and sends a sample-credit clear,
an a priori credit clear and an LLR abort, in any order. Once those have
been sent, a few cycles later, it returns the context to DISABLED with ``EVENT.DRAIN_DONE`` or ``EVENT.RESET_DONE``. A ``RESET`` that
reaches a DRAINING context after the drain has freed its space starts a full
reset, which frees the space again, so the neighbours can see a second clear
and a second abort for the context. The context then ends with
``EVENT.RESET_DONE`` alone. From the first
cycle in which ``CTX_STATE`` shows DISABLED, ``RING_PROD`` and ``RING_CONS``
read 0 and FAULT and any pending configuration are cleared. Configuration in
force, shares, reserves and statistics are kept. A command that does not apply
to the state in the cycle its write is performed is ignored. That is the state
a read accepted together with the write returns. For example, ``ENABLE``
written while a reset is in its last RESETTING cycle is ignored, even though
the context is DISABLED one cycle later. A ``DRAIN`` that applies still gives
way to a fault raised in that cycle or the next one.

A fault moves RUNNING or DRAINING to FAULTED, sets the cause in ``FAULT`` and
sets ``EVENT.FAULT``. A fault is raised in the cycle before the one in which
``CTX_STATE`` first shows FAULTED and ``FAULT`` shows its cause. An error of a
context in another state does not fault it. While FAULTED it adds its cause
to ``FAULT`` without setting ``EVENT.FAULT`` again, and while RESETTING or
DISABLED it changes neither.
Only the faulted context stops. Its issue stops at once, even
inside a group. The vectors issued before the fault are still detected and
packed, and their full LLR words leave as credits allow, while the open word
of a group that the fault cuts is dropped. A sink can rely only on the beats
of the block that leave being its first beats, in order and without a gap.
How far they reach into the vectors issued before the fault is free. The
context's stream can therefore end inside a block without ``TLAST``, and the
LLR abort at the completion of its reset closes that block.

The a priori state of a context is emptied at the completion of a drain or a
reset, when its space is freed. Every a priori LLR the context holds is
discarded, whether its block has ended or not, together with its block ends
and credits. The decoder treats the a priori credit clear as the end of every
a priori block it has sent for the context, so a block left behind can never
pair with a later one. For example, a drain that finds flagged blocks A and
B read ahead processes A, only checks B, and discards B's a priori block,
which may be stored already. After the next ``ENABLE``, the first flagged
block pairs with the first a priori block sent after the clear. A drain
finishes a flagged block only once its a priori LLRs have arrived, as it
does for samples, so a decoder that never sends them holds the drain until
software resets the context. A global reset empties the a priori state of
every context (see `Clock and reset`_).

Shares
~~~~~~

The scheduler gives each vector slot (one vector, four cycles) to a context
with a buffered group whose channel is ready and whose egress space can be
reserved. Contexts below their committed share are served first. The rest is
shared by weighted deficit round robin in proportion to ``WEIGHT``. A context
inside a block keeps its turn while its next group is still arriving, but
the slots in between go to other contexts. A context above its ceiling
share is not served. The QR engine is shared by the same
rules in its own account, charged with the QR cycles each job takes. A
context's next QR job is ready only after the engine has read the channel
block of its last one, so while other contexts wait for the engine a context
gets at most every other job. Among the contexts with credit in the QR
account, the one holding the most is therefore served first. For example, a
context of weight 16 among contexts of weight 1, with a QR job for every
block, gets about every other job.

``RATE[7:0]`` holds the committed share ``R`` and ``RATE[23:16]`` the ceiling
share ``C``, both in 1/256 of the vector slots and of the QR engine cycles. A
value of 0 means no commitment or no ceiling. For example, software writes
``R = 64`` for 25%.

============================= ==========================================================
share                         guarantee
============================= ==========================================================
committed slots (``R > 0``)   at least ``R/256`` of the slots in every window of 16,384
                              cycles (4,096 slots) while the context has an eligible group
committed QR time (``R > 0``) at least ``R/256`` of the engine cycles over a run while the
                              context has a QR job it can start. A 16,384-cycle window can
                              fall short by up to two jobs.
ceiling (``C > 0``)           at most ``C/256`` of the slots plus 48 (a burst of two groups
                              and the group in progress), and of the QR cycles plus 2,048
                              and the job in progress
============================= ==========================================================

A QR job is charged when it finishes, and its length is only known then.
Until then, the committed and ceiling buckets count it at the longest
length a job can report (1,023 cycles). A context with a QR ceiling is
therefore given a second job while its first one is queued or running only
if its ceiling bucket holds both at that length, and the same holds for a
second job taken from its commitment. For example, a context alone on the
engine with ``C = 24`` waits for each job to finish before the next one is
granted.

Groups are never split, so a committed context can wait for another
context's group of up to 16 vectors. To make up for this within every
window, the committed account fills at ``(R + 1.5)/256``, and a context that
always has work gets up to that much from its commitment (25.6% for
``R = 64``). Among the contexts that hold committed tokens, the one owed the
most is served first, so a large commitment does not queue behind a round of
small ones. The committed accounts of all contexts together must fit in the
pipeline, so the guarantee holds while

* the sum of ``2 R + 3`` over the contexts with ``R > 0`` is at most 512,
  that is, the committed shares plus 1.5 for each committed context add up
  to at most 256, and
* every context with ``R > 0`` has ``C = 0`` or ``C >= R + 2``.

For example, 16 committed contexts can hold 232 between them (90.6%), 4 can
hold 250, and a single committed context up to 254. The sum counts every
context, whatever its state, because a context keeps its ``RATE`` while it is
disabled.

The block refuses a ``RATE`` write that would leave this region. The write
is refused when its new fields break either rule for its own context, with
the other contexts' ``RATE`` as they are. A refused write leaves both fields
of ``RATE`` unchanged and sets ``EVENT.RATE_ERR``. This applies in every
context state, including DISABLED. For example, with contexts 0 to 14
committed to 15 each (a sum of ``15 x 33 = 495``), a write of ``R = 7`` to
context 15 is taken (495 + 17 = 512) and ``R = 8`` is refused (514). A write
of ``R = 64`` with ``C = 65`` is refused, and ``C = 66`` or ``C = 0`` is
taken. A write that lowers ``R`` or clears it is always taken when its
ceiling is 0 or at least ``R + 2``. A ceiling on a context without a
commitment (``R = 0``) can take any value. To move shares between contexts,
software lowers the one that gives first and raises the other afterwards.

A context gets its committed share or its weighted share of what the
other contexts' commitments leave, whichever is larger.

Every slot a context receives is charged to its deficit, committed or not,
so a context that has lived on its committed share can be far in debt. When a
``RATE`` write changes either field, we give the context one unit of credit
in both accounts if its deficit is lower (a deficit of 1 slot and of 1 QR
cycle). This is within the range that a backlogged context without a
commitment can have. A context whose ``RATE`` is set to 0 is then served in
its next turn of the weighted round robin, in both accounts. If it has an
eligible group throughout, it starts a group within ``64 (NUM_CTX + 2)`` cycles of the
cycle in which the write takes effect (1,152 cycles in the full build, 384 in
the reduced build). This covers the group in progress and one group of every
other context.

In the QR account the context goes ahead of every context that is not
served from its commitment, and it keeps its unit of credit, until it has
been granted a job. A job granted before the write and charged after it
does not take that credit away. Once the context has a QR job it can start,
it is granted one within 16 cycles after the job then running in the
engine has finished. Contexts whose ``RATE`` changed at about the same time
go first among themselves by credit.

Both bounds assume that the context's own ceiling does not hold it back.
Slots and QR jobs that other contexts take from their commitments in that
time come on top of them.

Egress space
~~~~~~~~~~~~

The egress memory holds 1024 words of 256 bits in 64 pages of 16 words.
Each context holds ``EGR_RSV`` reserve pages, and may take shared pages up to
its ceiling (a ceiling of 0 takes none). Space returns a page at a time, once
every word of the page has been read out. A group takes ``ceil(L Nt 2 b / 32)`` words (``L`` vectors) and
starts on a fresh word. The minimum reserve for a mode is ``ceil(G / 16) + 1``
pages, where ``G = Nt b`` is the words of a 16-vector group in that mode, so
that a group can be placed at any alignment. For example, Nt 8 with 64QAM has
``G = 24`` and needs 3 pages, and every mode with ``G`` up to 16 needs 2.

The reserve of a context always covers its configuration in force and its
pending one. A commit is checked against the reserve (see `Configuration
commit`_), and an ``EGR_RSV`` write while the context is DISABLED is
rejected, with ``EVENT.RSV_ERR`` set and both fields of ``EGR_RSV`` left as
they were, when either

* the sum of all contexts' reserves would exceed 64 pages, or
* the new reserve is below the minimum of ``CFG_ACTIVE``, or below the minimum
  of the pending configuration while ``CFG_STATUS.PENDING`` is set.

To move a context to a mode with a smaller minimum and then lower its
reserve, software commits the new mode first and writes ``EGR_RSV`` once the
mode is in force. An ``EGR_RSV`` write while the context is not DISABLED is
ignored without an event, like the other fields written only while disabled.

Interrupt
~~~~~~~~~

``o_irq`` is the OR over contexts of ``EVENT & EVENT_EN``, and is high in
exactly the cycles in which ``IRQ_STATUS`` is nonzero. An event bit is set
from the cycle after its cause: ``RESET_DONE`` and ``DRAIN_DONE`` one cycle
after ``CTX_STATE`` first shows DISABLED, ``FAULT`` one cycle after it first
shows FAULTED, and ``CFG_ERR``, ``CFG_BUSY``, ``RSV_ERR`` and ``RATE_ERR`` from
the cycle in which the write that raised them takes effect. ``IRQ_STATUS``
follows ``EVENT`` and ``EVENT_EN`` in the same cycle.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

============================================================== ======================================
case                                                           outcome
============================================================== ======================================
W1C write to EVENT in the cycle hardware sets a bit            the bit stays set
STAT_CLR in the cycle a counter increments                     the counter reads 0
CFG_COMMIT in the cycle the pending descriptor is read         the commit is checked against the state
                                                               after the read (it may become pending)
RING_PROD write while descriptors are being read               reads use the old index until the write
CTX_CMD RESET while the context's QR job runs                  the job finishes and is discarded
CTX_CMD RESET performed in the cycle a fault is raised         the reset wins, and the fault sets
                                                               neither FAULT nor EVENT.FAULT
RING_PROD write or commit while DRAINING, RESETTING or FAULTED undone at completion: RING_PROD reads 0
                                                               and no configuration is pending
Two contexts' credit messages                                  ``i_lcr`` takes one per cycle
A fault on a context already FAULTED                           cause bits accumulate, one event
CTX_CMD written in the cycle before the state changes          judged against the state of the write's
                                                               cycle (see `Contexts`_)
EGR_RSV write while a commit is pending                        checked against the larger of the
                                                               minimums of the configuration in
                                                               force and the pending one
A priori ``TLAST`` beat that finds four block ends, in the     the end leaves first, so the new end
cycle the oldest one's block issues its last group             is kept and nothing faults
A priori beat in the cycle its context's drain or reset        the beat is dropped and counts in
empties the a priori state                                     ``STAT_APR_DROP``, and the clear
                                                               takes its credit
A priori beats of several contexts in consecutive cycles       all are stored, whatever the order
                                                               and the contexts
Length mismatch and fifth block end in one cycle               one fault, both count in
                                                               ``STAT_APR_LEN``
APRI_ERR and LEN_ERR raised in one cycle                       both cause bits set, one event
Sample-credit clear and a priori credit clear of one context   both are sent, each on its own
                                                               sideband, in any order
============================================================== ======================================

Arithmetic
----------

This section defines every result bit-exactly. ``RND(x, s)`` is
``(x + 2^(s-1)) >> s`` with an arithmetic shift for ``s > 0``, and ``x`` for
``s = 0``. ``SAT(x, w)`` clamps a signed value to ``-(2^(w-1)-1)`` ...
``2^(w-1)-1`` (symmetric). ``SATU(x, w)`` clamps to ``0 ... 2^w-1``. A
complex product is formed exactly per component and rounded after.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``RSQ(x)`` takes an integer ``1 <= x < 2^40`` and returns ``(sh, f, y1)``:

1. ``sh`` is the largest even number such that ``x << sh < 2^40``.
2. ``f = (x << sh) >> 24`` (16 bits, at least 2^14).
3. ``y0 = T[(f >> 8) - 64]`` with
   ``T[i] = round(2^18 / sqrt(i + 64.5))`` for ``i`` = 0 to 191 (round half up).
4. ``t = (y0 y0) >> 14``, ``u = (f t) >> 16``, ``v = 3 * 2^14 - u``,
   ``y1 = min((y0 v) >> 15, 65535)``.

Then ``1/sqrt(x)`` is about ``y1 * 2^(sh/2 - 34)``.

MMSE sorted QR
~~~~~~~~~~~~~~

Inputs are ``H[i][j]`` (16-bit components), the noise variance ``nv`` and the
mode. ``(shv, fv, yv) = RSQ(max(nv, 1))``.

1. ``sigma = SATU(RND(nv yv, 34 - shv/2), 17)``.
2. The working matrix ``A`` has ``Nr + Nt`` rows and ``Nt`` columns of complex
   18-bit entries: rows ``0 .. Nr-1`` are ``H``, and row ``Nr + j`` is
   ``sigma`` in column ``j`` and 0 elsewhere. The order ``p[j] = j``.
3. For ``k = 0 .. Nt-1``:

   a. For each column ``j >= k``, ``n_j`` is the sum over all rows of
      ``Re(A)^2 + Im(A)^2``, exactly.
   b. ``m`` is the smallest ``j >= k`` with the smallest ``n_j``. Columns
      ``k`` and ``m`` of ``A`` are swapped, with ``p[k]`` and ``p[m]`` and
      with ``R[0..k-1][k]`` and ``R[0..k-1][m]``.
   c. If ``n_k < 64`` the column is deficient: ``R[k][k] = 0``, ``q_k = 0``
      and ``R[k][j] = 0`` for ``j > k``, and ``A`` is left as it is.
      Otherwise ``(sh, f, y1) = RSQ(n_k)``,
      ``R[k][k] = SAT(RND(f y1, 10 + sh/2), 20)`` and, for every row,
      ``q_ik = SAT(RND(A_ik y1, 20 - sh/2), 16)`` per component.
   d. For each ``j > k`` (non-deficient ``k``):
      ``R[k][j] = SAT(RND(sum_i conj(q_ik) A_ij, 14), 20)``, then for every
      row ``A_ij = SAT(A_ij - RND(q_ik R[k][j], 14), 18)``.

4. ``Q^H[k][i] = conj(q_ik)`` for feed rows ``i < Nr``.
5. With ``amp`` = 46341, 20724 or 10112 for QPSK, 16QAM, 64QAM,
   ``R'[k][l] = SAT(RND(R[k][l] amp, 16), 18)`` per component.

The search runs on ``2 Nt`` real levels. Sorted stream ``k`` gives real level
``2k`` (in-phase) and ``2k+1`` (quadrature). The real matrix ``U`` is upper
triangular: for ``l >= k``, row ``2k`` has ``Re R'[k][l]`` in column ``2l``
and ``-Im R'[k][l]`` in column ``2l+1``, and row ``2k+1`` has
``Im R'[k][l]`` in column ``2l`` and ``Re R'[k][l]`` in column ``2l+1``. Both
diagonal entries of stream ``k`` are ``r_k = R'[k][k]``, which is not negative.

Rotation
~~~~~~~~

``z_k = SAT(RND(sum_{i<Nr} Q^H[k][i] y_i, 14), 20)`` per component, for
``k < Nt``. Real level ``2k`` takes ``Re z_k`` and ``2k+1`` takes ``Im z_k``.

K-best search
~~~~~~~~~~~~~

Symbols are odd integers ``s`` with ``|s| <= P-1`` for ``P`` = 2, 4 or 8 PAM
levels. ``K`` is the context's list size. A survivor has a metric, a valid
flag and symbols for the levels above. The list starts with one valid survivor
of metric 0. For real level ``r`` from ``2Nt-1`` down to 0, each valid parent
``p`` (its rank in the list) makes children:

1. ``b = SAT(z_r - sum_{j>r} U[r][j] s_j, 18)`` from the exact sum.
2. With ``r_d = U[r][r]``, the first child is ``c0 = 2n - (P-1)``, where ``n``
   counts the thresholds ``2 m r_d`` (``m`` from ``-(P/2-1)`` to ``P/2-1``)
   with ``b >= 2 m r_d``.
3. Children follow Schnorr-Euchner order: after ``c0`` they alternate
   between the two sides of ``c0``, starting upwards when ``b >= c0 r_d`` and
   downwards otherwise (``c0+2, c0-2, c0+4, ...`` or ``c0-2, c0+2, ...``),
   skipping points outside the constellation. Each parent makes
   ``min(K, P)`` children. The child rank is its position in this order.
4. A child's metric is ``SATU(metric_p + SATU(RND((b - s r_d)^2, 6), 22), 22)``.

The new list holds the ``K`` smallest children under the key (metric, parent
rank, child rank), in that order. Fewer than ``K`` valid children leave the
rest of the list invalid.

Soft output
~~~~~~~~~~~

Survivor 0 is the decision. For a bit of a stream's symbol, the counter-
hypothesis is the first valid survivor in list order whose bit differs from
the decision's. The bits of a real level come from the PAM index
``i = (s + P - 1) / 2`` in Gray code ``i xor (i >> 1)``, most significant bit
first. Sorted stream ``k`` is user ``p[k]``.

The scale is ``scale_m = ((yv yv) >> 14) LLR_SCALE`` and
``scale_s = 52 - shv``. For a bit with a counter-hypothesis of metric ``d_c``,
the magnitude is ``min(RND((d_c - d_0) scale_m, scale_s), 127)``. Without one
it is ``CLAMP``. The LLR is the magnitude when the decision's bit is 0 and its
negative when the bit is 1.

Soft output with a priori LLRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block is detected with a priori LLRs ``L_A,j``, for ``j`` from 0 to
``2 Nt b - 1`` in output order. They are the vector's LLRs from the a priori
stream for a flagged block, with -128 read as -127, and 0 for a block without
the flag. The list from the search does not change. The a priori LLRs
re-order it before the counter-hypotheses are found, in the manner of a list
sphere detector.

The list is taken in its merge order, entries ``i`` from 0 to ``K-1`` with
metric ``d_i`` and invalid entries last, and ``x_i,j`` is bit ``j`` of entry
``i``, formed as in the previous section (Gray code of the PAM index, sorted
stream ``k`` giving user ``p[k]``). For every valid entry:

1. ``D_i = min(RND((d_i - d_0) scale_m, scale_s), 8191)``, 13 bits unsigned,
   with the product and rounding of the LLR magnitude above.
2. ``p_i`` is the sum over ``j`` of ``max(0, L_A,j)`` where ``x_i,j = 1`` and
   of ``max(0, -L_A,j)`` where ``x_i,j = 0``. It is at most
   ``48 x 127 = 6096`` (13 bits).
3. ``m_i = D_i + p_i``, at most 14,287 (14 bits).

The valid entries are sorted by ``(m_i, i)`` in ascending order, so equal
metrics keep the merge order, and the invalid entries stay after them. The
first entry ``e`` of the new order is the decision. For bit ``j``, the
counter-hypothesis is the first valid entry ``c`` in the new order whose bit
differs from ``x_e,j``. With one, ``L_D = m_c - m_e`` when ``x_e,j = 0`` and
``L_D = m_e - m_c`` when ``x_e,j = 1``, and the output LLR is the extrinsic
``SAT(L_D - L_A,j, 8)``, from -127 to 127. Without one, the output is
``CLAMP`` when ``x_e,j = 0`` and ``-CLAMP`` when it is 1, with no
subtraction.

With every ``L_A,j`` at 0, ``p_i`` is 0, the new order is the merge order and
``D_0`` is 0, so every output LLR equals the one of the previous section bit
for bit. In max-log arithmetic ``L_D - L_A,j`` is exactly the extrinsic LLR,
because bit ``j``'s own a priori term is the same for every entry on one side
of the bit. Note that a candidate favoured only by the a priori LLRs cannot
enter the list, since the search uses the channel metric alone. Strong a
priori LLRs therefore give more bits without a counter-hypothesis.
