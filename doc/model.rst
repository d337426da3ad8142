Juvisy-MUD reference models
===========================

We keep two C++ models of the detector datapath in ``dv/model``. The
bit-exact model (``jmd_model.h``) follows the "Arithmetic" section of
``interface.rst`` to the bit and is what the unit testbenches compare against.
The floating-point model (``jmd_double.h``) runs the same algorithm in double
precision without any quantization and serves as the yardstick for the
fixed-point formats.

Bit-exact model
---------------

The model works one vector at a time and exposes each datapath step, so a
testbench can check a single unit:

=============== ================================================================
function        result
=============== ================================================================
``rsq``         ``(sh, f, y1)`` of the reciprocal square root
``sorted_qr``   ``Q^H``, complex ``R``, the real ``U`` matrix, ordering, ``sigma``
                and the soft-output scale, zero padded to the build
``rotate``      the ``2 NT_MAX`` real ``z`` values of one vector
``root_list``   the list entering the first level stage
``level_step``  the list after one real level
``search``      all ``2 Nt`` level steps
``soft``        LLRs of one vector in user order
``detect``      ``rotate``, ``search`` and ``soft`` in a row
=============== ================================================================

Every intermediate is a 64-bit integer, and ``RND``, ``SAT`` and ``SATU`` are
applied exactly where the specification places them. Lists always hold
``K_MAX`` entries. Entries at rank ``K`` or more, and entries left empty for
lack of children, are invalid. The model fills an invalid entry with metric 0
and zero symbols, but only its valid flag is defined, so a testbench must mask
the rest when it compares survivors. A survivor's symbol is 0 on every level
that has not been decided yet. ``level_step`` takes a row of ``U`` as its
``urow`` argument, so ``urow[row]`` is ``r_d``.

``sorted_qr`` can also return its internal state (``QrTrace``): the ``q``
columns over all ``Nr + Nt`` rows of the working matrix, the norm of each
selected column and the deficient flags. The self tests use it to rebuild
``[H; sigma I]``.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model takes these readings where ``interface.rst`` leaves room:

* Schnorr-Euchner order keeps alternating sides of ``c0`` and drops points
  outside the constellation. Once one side is used up, the remaining children
  come from the other side in order of distance (``c0 = 7`` at 64QAM gives
  7, 5, 3, 1, ...).
* The projection sum of QR step 3d and the update run over all ``Nr + Nt``
  rows of the working matrix, including the ``sigma`` rows.
* ``CLAMP`` is used only for a bit without a counter-hypothesis. A magnitude
  computed from a counter-hypothesis is limited to 127, even when ``CLAMP`` is
  smaller.
* ``H`` components of -32768 are taken as they are. The working matrix has 18
  bits, so no saturation is needed.
* A noise variance of 0 gives ``sigma = 0``, and the LLR scale comes from
  ``RSQ(1)``, so nearly every magnitude reaches 127.

Floating-point model
--------------------

The floating-point model builds ``[H; sigma I]`` with ``sigma = sqrt(nv)``,
runs modified Gram-Schmidt with minimum-norm column selection, scales ``R`` by
the exact amplitude ``1/sqrt(2)``, ``1/sqrt(10)`` or ``1/sqrt(42)`` and
searches with the same list size, child count and ordering key as the
hardware. Metrics are plain squared distances, and LLRs come out in nats
(``(d_c - d_0) / nv``). A bit without a counter-hypothesis gets
``CLAMP / LLR_SCALE``, which is ``CLAMP`` after the hardware scaling. A column
whose remaining squared norm is below ``64 x 2^-22`` is treated as zero, as in
the hardware.

Channel models
--------------

``jmd_channel.h`` draws the channels used by the accuracy sweep and the QR
check. Every entry of ``H`` has unit average energy.

* ``iid``: independent Rayleigh entries, CN(0, 1).
* ``coupled``: a Kronecker model ``H = C_f^(1/2) G C_u^(1/2)`` with ``G``
  i.i.d. Rayleigh and exponential correlation matrices, ``rho^|i-j|`` with
  ``rho = 0.7`` between feeds and ``rho = 0.5`` between users. The square
  roots are Cholesky factors.
* ``rank``: ``H = A B / sqrt(r)`` with an inner size ``r`` below ``Nt``, so
  ``H`` has rank ``r``.

The coupled model stands for a multibeam front end with tightly packed beams.
Adjacent feeds are beams whose patterns overlap near their crossover, so one
user is seen by neighbouring feeds with strongly correlated fading. That
correlation falls off with beam distance, which the exponential profile
captures with a single parameter. Users served by adjacent beams are close in
angle, so their signatures across the feeds are similar as well, though less
than those of two feeds, hence the smaller ``rho``. Correlated columns make
``R`` worse conditioned than in the i.i.d. case and stress both the sorting
and the working formats.

Accuracy
--------

``accuracy.cpp`` compares the symbol error rate (SER) of the two models at 16
feeds, 8 streams, 64QAM and ``K = 16``. The SNR is ``1/nv``, the energy one
stream delivers to one feed over the noise variance. Each vector gets a new
channel. ``H`` and ``y`` are quantized with 1.0 = 2048 (LSB 2^-11). A
received component then has a standard deviation of about 2.0 (4096 LSB), so
the 16-bit full scale is 8 standard deviations away. The program counts
clipped samples and fails if there is one.
The floating-point model sees the unquantized ``H`` and ``y``, so the gap
includes input quantization.

Both models detect the same vectors, which are drawn from fixed seeds per
channel model, SNR step and chunk of 500 vectors. The SNR steps by 0.5 dB from
10 dB until both SERs are below 1e-2. Every point runs until both models have
counted 5000 symbol errors. The SNR at SER 1e-2 is interpolated linearly in
log SER between the two points around it. The requirement is a gap of at most
0.2 dB on both channel models. The program exits non-zero if the gap exceeds
it, if the crossing is not found or if a sample clips.

Measured with ``make accuracy``, which takes
4.5 min with 2 threads on a loaded machine. The result does not depend on the
thread count.

============= ============== =============== ======== ===========
channel       fixed SNR      double SNR      gap      requirement
============= ============== =============== ======== ===========
iid Rayleigh  11.140 dB      11.139 dB       0.001 dB 0.2 dB
coupled beams 13.801 dB      13.800 dB       0.001 dB 0.2 dB
============= ============== =============== ======== ===========

The SNR columns give the point where each model reaches SER 1e-2.

Near SER 1e-2 the two models decide differently on about 0.2 % of the symbols
(for example 207 of 752000 at 11.5 dB on the i.i.d. channel). Because both
models see the same vectors, the gap is known to about 0.01 dB, much finer
than the spread of either SNR figure on its own.

Self tests and the QR check
---------------------------

``make test-model`` runs ``test_model.cpp``. It checks the
RSQ table and Newton step against a second implementation and bounds the
relative error of ``RSQ`` by 1.5e-4 (6.7e-5 is reached). It rebuilds
``[H; sigma I]`` from ``q`` and ``R`` and checks the ``U`` layout. At
``Nt = 2``, QPSK and ``K = 16``, the final list must hold all 16 hypotheses, and
decisions and LLRs must equal an exhaustive max-log search over the same
integer metrics. ``level_step`` is compared with a brute-force sort of every
child, including forced metric ties and saturated metrics. The remaining
tests cover zero columns, duplicated columns, rank-one and all-zero ``H``
with ``nv = 0``, the rank threshold at a norm of 64, noise-free detection in
both builds, the LLR scale against ``(d_c - d_0) / nv``, and the
floating-point model.

``make test-model`` then runs ``qr_check.py``. The script
drives ``jmd_modeltool``, which prints the model's sorted QR of a seeded
channel as JSON, and repeats the sorted QR in NumPy on i.i.d., coupled and
rank-deficient channels. The ordering must match, except where the model's
column is within 1e-3 relative, or within the rounding error of the working
matrix, of the shortest column, in which case the script follows the model.
``R`` and ``Q^H`` must match within a tolerance built from the working LSB.
That tolerance grows with each projection step and with ``|R_kj| / R_kk``,
the usual error growth of Gram-Schmidt. On normal channels the largest error
is about 0.3 of the tolerance.

A column whose exact remaining length is within the rounding error of zero
(only rank-deficient ``H`` with ``nv = 0`` or at 40 dB) is at the noise floor
of the fixed-point QR. The model may flag it deficient or normalize its
rounding noise, because a norm of 64 (8 LSB) lies inside that noise after a
few projections. The script accepts either for such a stream, checks that
``R_kk`` stays at the noise level, and prints how many streams fell in this
class.
