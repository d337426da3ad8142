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
``soft``        LLRs of one vector in user order, extrinsic when a priori
                LLRs are given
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

A priori LLRs
~~~~~~~~~~~~~

``soft`` and ``detect`` have overloads that take the vector's a priori LLRs,
``2 Nt b`` signed 8-bit values in output order and in the units of the output
LLRs. They follow "Soft output with a priori LLRs" in ``interface.rst``. An
empty vector stands for all zero, which is how an unflagged block is detected.
The overloads without a priori LLRs keep the release 1.0 code, so the self
tests can compare the two paths. A vector of the wrong length is refused.

The a priori LLRs never reach the search. ``soft`` adds the penalty ``p_i`` to
each entry's channel term ``D_i``, re-sorts the list by ``m_i`` and subtracts
``L_A`` from the result. For example, take ``L_A = -10`` on the first bit and
two entries at ``D = 0`` and ``D = 10`` that differ only in that bit, entry 0
holding a 0. Both reach ``m = 10``, entry 0 stays the decision and the bit's
output is ``0 - (-10) = 10``.

An output LLR depends only on the smallest ``m`` on each side of its bit, so
the order among equal ``m`` never shows in the LLRs. Neither does the limit of
8191 on ``D_i``, because an entry at that limit is at least
``8191 - 6096 = 2095`` above the decision and its bit saturates anyway. To
check both, ``soft`` can return ``SoftTrace``, which holds ``D_i``, ``p_i``
and ``m_i`` of every list entry and the new order.

The floating-point model takes its a priori LLRs in nats as ``double`` values
and runs the same steps without rounding or limits. ``D_i`` is
``(d_i - d_0) / nv`` and the output is ``L_D - L_A``. A bit without a
counter-hypothesis still gets ``CLAMP x 16 / LLR_SCALE`` nats with nothing
subtracted.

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

Extrinsic information with a priori LLRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``accuracy --apriori`` gives both models Gaussian a priori LLRs and compares
the extrinsic mutual information of their outputs. It runs at 16 feeds, 8
streams, 64QAM and ``K = 16``, at the SNR where the sweep above finds SER 1e-2
(11.14 dB on the i.i.d. channel and 13.80 dB on the coupled one), with
``CLAMP`` 127 and a new channel for each of 100,000 vectors per channel model.
For an a priori information ``I_A`` of 0, 0.5 and 0.9 bit we take
``sigma_A = J^-1(I_A)`` (0, 2.0435 and 3.8775), and each bit gets
``L_A ~ N(+-sigma_A^2 / 2, sigma_A^2)`` in nats, positive for a sent 0. ``J``
is computed by quadrature and inverted by bisection. The floating-point model
takes these values as they are. The bit-exact model takes them times
``LLR_SCALE / 16``, rounded and saturated to 8 bits, so the gap includes the
quantization of the a priori LLRs.

The information of each output is estimated from the sent bits as
``I_E = 1 - E[log2(1 + exp(-x L_E))]``, with ``x = 1`` for a 0 and -1 for a 1
and the bit-exact LLRs divided by ``LLR_SCALE / 16``. The requirement is a
gap ``|I_E,fixed - I_E,double|`` of at most 0.02 bit at every ``I_A`` on both
channel models. The program also fails if a sample clips, or if the bit-exact
SER at the chosen SNR lies outside 0.8e-2 to 1.25e-2, which catches an SNR
left stale by a change to the sweep.

Measured with ``make accuracy-apriori``, which runs the program at the reset
``LLR_SCALE`` of 16 (one LSB per nat) and at 64, and takes about 2 min with 2
threads on a loaded machine. The SER at the chosen SNR was 1.04e-2 (i.i.d.)
and 1.03e-2 (coupled).

============= ===== ========= ========== ========= ========
channel       I_A   LLR_SCALE I_E double I_E fixed gap
============= ===== ========= ========== ========= ========
iid Rayleigh  0     16        0.9927     0.9927    -0.00005
iid Rayleigh  0.5   16        0.9945     0.9944    -0.00004
iid Rayleigh  0.9   16        0.9953     0.9953    -0.00003
iid Rayleigh  0     64        0.9929     0.9929    0.00000
iid Rayleigh  0.5   64        0.9946     0.9946    0.00000
iid Rayleigh  0.9   64        0.9955     0.9955    0.00000
coupled beams 0     16        0.9908     0.9907    -0.00015
coupled beams 0.5   16        0.9957     0.9955    -0.00015
coupled beams 0.9   16        0.9967     0.9966    -0.00009
coupled beams 0     64        0.9920     0.9920    -0.00002
coupled beams 0.5   64        0.9968     0.9968    -0.00003
coupled beams 0.9   64        0.9979     0.9980    0.00005
============= ===== ========= ========== ========= ========

The gaps are in bits, against a requirement of 0.02 bit, and each is known to
about 0.0002 bit (twice the standard error over vectors, printed by the
program). The floating-point ``I_E`` changes with ``LLR_SCALE`` because its
``CLAMP`` in nats does.

Note that this check has little power at SER 1e-2. The channel alone already
gives about 0.99 bit, so ``I_E`` hardly moves with ``I_A``, and a bit-exact
model that ignored its a priori LLRs entirely would still stay within
0.02 bit. The exhaustive test of ``make test-model`` is what pins the a priori
arithmetic down. The estimate also assumes consistent LLRs and charges a
confident wrong LLR heavily, so at much lower SNR, where many clamped bits are
wrong, it can go negative.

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

The a priori tests run in every mode of both builds. A priori LLRs of 0, or
an empty vector, must give the release 1.0 LLRs bit for bit and keep the list
order, and a -128 must give exactly the LLRs of -127. At ``Nt = 2``, QPSK and
``K = 16`` the test forms ``D``, ``p`` and ``m`` of all 16 hypotheses itself
and takes the extrinsic LLR as the smallest ``m`` with the bit at 1, less the
smallest with the bit at 0, less ``L_A``, saturated to 127. The a priori LLRs
are drawn as zero, uniform, small, only +127, -127 and -128, or a mix, so that
decisions move, ``m`` ties and both ``D`` and the output saturate in
thousands of vectors. ``SoftTrace`` must agree on ``D``, ``p``, ``m`` and an
order ascending in ``(m, list rank)``. Hand-made lists check equal ``m`` and
a bit without a counter-hypothesis, which keeps ``CLAMP`` whatever its
``L_A``. The floating-point model must give its release LLRs for a priori
LLRs of 0 and match the exhaustive max-log in doubles within 1e-9.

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
