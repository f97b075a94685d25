==============================
Nekkar-MIMO Inverter Numerics
==============================

1. Algorithm
============

The root inverts ``G + s*I`` for every valid bundle with an elimination in
floating point. Each complex entry carries one exponent shared by its I and Q
mantissas, so no scaling of the matrix as a whole is needed and any row may
grow to ``1/s`` while the others stay near one. The elimination is the LDL^H
factorization of the matrix applied in Gauss-Jordan form: step k takes pivot
``delta_k`` of LDL^H, forms column k of L, and leaves both the Schur complement
and the growing inverse in one Hermitian array. After the last step the array
holds ``-(G + s*I)^-1``. The result is then rounded to the mantissas mu, M = 20
bits each for I and Q, with one exponent per row and the column shifts, and the
row fields are derived from it.

Every step below is bit-exact. The reference model implements exactly these
steps, with N = ``NKR_LAYERS``. Rules that this section does not restate, such
as the field layouts of the streams, are those of the architecture document
(sections 3 and 4), and UF16 is the format of the interface document (section
4.4).

1.1 Conventions
---------------

All quantities are integers or integers times a power of two. The operators
below are used throughout.

=====================  ========================================================
operator               definition
=====================  ========================================================
``bitlen(x)``          bits of the unsigned integer x, ``bitlen(0) = 0``
``sbl(x)``             signed bit length, the width of the shortest two's
                       complement form, ``bitlen(x) + 1`` for x >= 0 and
                       ``bitlen(-x - 1) + 1`` for x < 0, so ``sbl(0) = sbl(-1) = 1``
``rnd(x, k)``          ``floor((x + 2^(k-1)) / 2^k)`` for k > 0, ``x * 2^-k`` for
                       k <= 0 (exact left shift), round half up
``flr(x, k)``          ``floor(x / 2^k)``, k >= 0, arithmetic right shift
``sat_w(x)``           clamp to ``[-(2^(w-1) - 1), 2^(w-1) - 1]``
``ceil``, ``floor``    of a rational number, toward plus and minus infinity
=====================  ========================================================

``rnd`` and ``flr`` act on I and Q separately. A complex product is exact,
``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``, and ``conj`` negates Q.

1.2 Internal float
------------------

An internal float holds a complex mantissa ``(m_I, m_Q)``, each a signed W-bit
integer, and a signed exponent e, with value ``(m_I + j m_Q) * 2^e``. The
mantissa width is W = 24, settled by the study of section 3. A float is zero
when both mantissas are zero, and its exponent then has no meaning.

The rounding ``nf(x_I, x_Q, e)`` turns the exact value ``(x_I + j x_Q) * 2^e``
into a float. With ``b = max(sbl(x_I), sbl(x_Q))`` and ``k = b - (W - 1)`` it
gives

``m_I = rnd(x_I, k)``, ``m_Q = rnd(x_Q, k)``, exponent ``e + k``.

The larger mantissa magnitude is then between ``2^(W-3)`` and ``2^(W-2)``
inclusive, and rounding can never overflow W bits. A result whose exponent is
below -511 is zero, and an exponent above 511 is set to 511 (neither occurs
with a legal Gram). Every float in this section comes out of ``nf``, so a
nonzero real float p has ``2^(W-3) <= m_I <= 2^(W-2)``.

1.3 Noise variance
------------------

The noise variance sigma^2 is computed in UF16 with bias 0 from the residual
energy R (``NKR_RESID_W`` bits, signed) and the degrees of freedom dof (16-bit
unsigned) of the tag beat. When dof is zero or R is at most zero, the computed
code is 0.
Otherwise, with ``ROM_R`` the reciprocal seed table (``nkr_recip_rom``, seed
``min(4095, round(4096 / (1 + (i + 1/2)/256)))`` for index i):

.. code-block:: text

    bd = bitlen(dof)                     1 to 16
    x  = dof * 2^(16 - bd)               2^15 <= x < 2^16
    y0 = ROM_R[floor(x / 2^7) mod 256]
    v  = x * y0
    y1 = y0 * (2^28 - v)
    q  = flr(y1, 20)
    P  = R * q                           sigma^2 = P * 2^(-22 - bd)

P is converted to UF16 with bias 0 by the rule of section 1.8. The noise
variance is the larger of this code and ``cfg_noise_floor``, compared as
unsigned 16-bit codes. It goes out in the tag beat of the inverse bundle.

The regularization scale is ``s_sigma = 2^(2F) * sigma^2`` as the float
``nf(2048 + mant, 0, exp - 11 + 2F)`` for a UF16 exponent ``exp > 0`` and
``nf(mant, 0, 2F - 10)`` for ``exp = 0``, with F from the snapshot. The matrix
uses ``s = s_sigma`` in MMSE mode and ``s = 0`` in ZF mode. The SINR uses
``s_sigma`` in both modes.

1.4 Input matrix
----------------

K is the snapshot layer count, and ``Ke = min(K, N)``. For every index
``j < Ke`` the pivot scale ``p_j = ceil(bitlen(G_jj) / 2)`` (0 when
``Re G_jj <= 0``) and the column shift ``c_j = max(0, 17 - p_j)`` are taken
from the real part of the Gram diagonal. ``c_j`` is the largest left shift for
which ``conj(h_aj) << c_j`` never exceeds 18 bits, because every component of
``h_aj`` is at most ``sqrt(G_jj)``. For ``j >= Ke``, ``p_j = c_j = 0``.

The array T holds the upper triangle ``T[i][j]``, ``i <= j``, of floats.

=====================  =========================================================
entry                  initial value
=====================  =========================================================
``i = j < Ke``         ``nf(Re G_jj + s)`` with Q zero, computed exactly and
                       rounded once (the Gram Q of the diagonal is ignored)
``i < j < Ke``         ``nf(Re G_ij, Im G_ij, 0)``
``i = j >= Ke``        ``nf(1, 0, 0)``
others                 zero
=====================  =========================================================

So the layers above Ke form an identity block and never touch the others.

1.5 Elimination
---------------

N steps follow, k = 0 to N - 1. Step k keeps the array in the index order
``k, k+1, ..., N-1, 0, ..., k-1``, so its pivot is always the first row, and
the array position ``(i, j)`` of step k is the matrix entry of indices
``((i + k) mod N, (j + k) mod N)``. Only positions with ``i <= j`` exist. The
result of step k is the array of step k + 1 in the same form, so after step
N - 1 the positions are in natural order again. Each step does the following.

*Pivot.* ``p = T[0][0]`` is real. For ``k < Ke`` it is checked against the
thresholds below, every comparison exact on the true values, and replaced by
the stated float when it is below. For ``k >= Ke`` it is used as it is and
raises no flag.

============  ====================================  =======================  ==========
mode          condition                             p becomes                flag
============  ====================================  =======================  ==========
ZF            ``p < zt * 2^(2 p_k - 16)``           ``nf(zt, 0, 2p_k-16)``   ILL_COND
MMSE          ``p < cfg_mmse_thresh * 2^-8 * s``    unchanged                NEAR_SING
MMSE, s > 0   ``p < s``                             ``s``                    none
MMSE, s = 0   ``p < 2^(2 p_k - 16)``                ``nf(1, 0, 2p_k-16)``    NEAR_SING
============  ====================================  =======================  ==========

Here ``zt = max(cfg_zf_thresh, 1)``, so the ZF threshold is a Q0.16 fraction of
the pivot's equilibrated diagonal ``2^(2 p_k)``. The MMSE check with
``cfg_mmse_thresh`` (Q8.8) applies only when s > 0 and the register is
nonzero. A pivot at or below zero is below every threshold. The clamp of an
MMSE pivot to s never changes an exact result, because every pivot of
``G + s*I`` is at least s, and only catches rounding.

*Reciprocal.* The pivot ``p = (m, 0) * 2^e`` has ``2^(W-3) <= m <= 2^(W-2)``.
When ``m = 2^(W-2)`` it is taken as ``m = 2^(W-3)`` and ``e + 1``. Then

.. code-block:: text

    y0  = ROM_R[floor(m / 2^(W-11)) mod 256]
    v   = m * y0
    y1  = y0 * (2^(W+10) - v)
    inv = nf(y1, 0, -e - 2W - 18)

which is one Newton step from the 12-bit seed, accurate to about 2^-17.5. The
same value is used everywhere in the step, so its error only moves the pivot.

*Row factors.* For every ``i >= 1``, ``r_i = nf(q_I * i_I, -q_Q * i_I,
e_q + e_inv)`` with ``q = T[0][i]`` and ``inv = (i_I, 0) * 2^e_inv``, that is
``r_i = conj(T[0][i]) * inv``, which is entry i of column k of L.

*Update.* For ``1 <= i <= j``, the new entry ``T'[i-1][j-1] = upd(T[i][j],
r_i, T[0][j])``, where ``upd(a, r, q)`` forms ``a - r*q`` as follows. Let
``e_p = e_r + e_q``.

* When ``r*q`` is nonzero and either a is zero or
  ``e_p + 2W - 3 >= e_a + W - 2``, the product leads. The window exponent is
  ``e_L = e_p``, the product is ``P = m_r * m_q`` exactly, and
  ``A = m_a * 2^(e_a - e_p)``, an exact left shift when ``e_a >= e_p`` and
  otherwise ``flr(m_a, min(e_p - e_a, 2W))``.
* Otherwise a leads. ``e_L = e_a - (W - 1)``, ``A = m_a * 2^(W-1)``,
  ``d = min(e_L - e_p, 2W)``, and the product is formed from the shifted
  operand, ``P = m_r * (flr(q_I, d) + j flr(q_Q, d))``, or zero when r or q is
  zero.
* Both zero give zero.

The result is ``nf(A_I - P_I, A_Q - P_Q, e_L)``. On the diagonal (``i = j``)
the Q part of ``A - P`` is set to zero before ``nf``, so diagonal entries stay
real.

*Pivot row.* ``T'[i-1][N-1] = r_i`` for ``1 <= i <= N-1`` and
``T'[N-1][N-1] = (-i_I, 0) * 2^e_inv``, the negated reciprocal.

After step N - 1, ``D_ij = -T[i][j]`` for ``i <= j`` (both mantissas negated,
exact) and ``D_ji = conj(D_ij)``. Within the rounding of section 2, D is
``(G + s*I)^-1`` of a matrix whose clamped pivots were raised.

1.6 Output fields
-----------------

Rows and columns at or above Ke are zero in every field and in mu. For each
row ``l < Ke`` the following is computed, where ``D_lj = (m_I + j m_Q) *
2^e_lj`` and maxima run over the nonzero ``D_lj`` with ``j < Ke``.

*Row exponent and mu.*

.. code-block:: text

    r_l   = max_j (e_lj - c_j) + W - 1 - M
    T_l   = -(F + r_l + 18)
    if T_l < 0:  r_l = -(F + 18), T_l = 0, set WEIGHT_SAT
    mu_lj = sat_M(rnd(m_lj, r_l + c_j - e_lj))        on I and Q

So ``D_lj = mu_lj * 2^(r_l + c_j)`` within half an LSB, the largest mu of the
row has magnitude 2^(M-2) to 2^(M-1), and ``T_l = gsh_l + wsh_l``. A shift
``r_l + c_j - e_lj`` below -60 is taken as -60. ``T_l < 0`` needs a noise
floor below one LSB squared or a clamped ZF pivot of a nearly empty column.

*Squared row norm.* For ZF ``n_l = D_ll``. For MMSE, with
``E_l = max_j e_lj``:

.. code-block:: text

    a_j  = flr(m_I of D_lj, W - 18),  b_j = flr(m_Q of D_lj, W - 18)
    A    = sum_j flr(a_j^2 + b_j^2, min(2 (E_l - e_lj), 63))
    S    = nf(A * m_s, 0, e_s + 2 (E_l + W - 18))          s * sum_j |D_lj|^2
    X    = m_D * 2^W - Y,  with m_D the mantissa of D_ll and
           Y = m_S * 2^k, k = e_S - e_D + W, for 0 <= k <= W (k > W as W),
           Y = flr(m_S, -k) for k < 0, Y = 0 when S is zero
    X    = max(X, m_D * 2^(W - 13))
    n_l  = nf(X, 0, e_D - W)

The floor ``D_ll * 2^-13`` lies above the error of this computation, so
``n_l`` never falls below its true value by more than a factor of two, and the
weights never saturate because of it.

*Shifts.* With ``n_l = m_n * 2^e_n`` and ``lam = e_n + W - 2`` (so
``n_l <= 2^lam``):

.. code-block:: text

    wsh_l = floor((-4 - 2F - lam) / 2), clamped to 0..63, then to at most T_l
    gsh_l = min(127, T_l - wsh_l)

This makes the weight row norm ``2^(F + wsh_l + 18) * sqrt(n_l)`` at most 2^16,
one bit below the 18-bit limit, since ``n_l * 2^(2F)`` is the squared norm of
row l of W in symbol per input LSB.

*DL normalization.* ``beta_l = 2^-(wsh_l + 18 + F) / sqrt(n_l)``, so the
precoder row ``beta_l * a_l`` has unit norm for every layer and every layer is
sent with the same power. With ``ROM_S`` the reciprocal square root seed table
(``nkr_rsqrt_rom``, index ``{parity, 8 fraction bits}``):

.. code-block:: text

    m = m_n, e = e_n, and m = 2^(W-3), e + 1 when m_n = 2^(W-2)
    E  = e + W - 3,  par = E mod 2
    y0 = ROM_S[par * 256 + floor(m / 2^(W-11)) mod 256]
    u  = m * y0^2 * 2^par
    y1 = y0 * (3 * 2^(W+21) - u)
    beta_l = scale(y1, -W - 34 - (E - par)/2 - (wsh_l + 18 + F))

*Bias and SINR.* ``t_l = nf(m_s' * m_D, 0, e_s' + e_D)`` with ``s_sigma =
m_s' * 2^e_s'`` (t_l is zero when s_sigma is zero), and ``rcp(x)`` is the
reciprocal of section 1.5 applied to a positive real float x.

===========  ==================================  =====================================
mode         bias_l                              sinr_l
===========  ==================================  =====================================
ZF           mant 2^17, exp 17 (exactly 1.0)     ``uf16(rcp(t_l), 15)``
MMSE         ``scale(rcp(u_l))``                 ``uf16(u_l * rcp(t_l), 15)``
===========  ==================================  =====================================

For MMSE, ``tq = t_l * 2^30`` taken as ``m_t * 2^(e_t + 30)`` (exact left shift
of at most 40, a larger shift as 2^40) or ``flr(m_t, -(e_t + 30))``,
``uq = max(1, 2^30 - tq)`` and ``u_l = nf(uq, 0, -30)``, so ``u_l = 1 - t_l``
and ``bias_l = 1/(1 - t_l)``, ``sinr_l = 1/t_l - 1``. For ZF
``sinr_l = 1/t_l``. The product ``u_l * rcp(t_l)`` is exact before
conversion. A zero ``t_l`` gives sinr 0xFFFF.

1.7 Flags and the stream
------------------------

A bundle whose tag beat carries INVALID or INCOMPLETE gives only a tag beat,
with the received flags and INVALID set and a zero noise field. Every other
bundle gives the tag beat, ``NKR_IB_FIELD_BEATS`` field beats and the mu rows,
with the received flags and ILL_COND, NEAR_SING and WEIGHT_SAT ORed in as set
above. Field ``csh`` of row l is ``c_l``. Unused bits are zero.

Each mu is a 2M-bit word ``{Q, I}`` with I in the low M bits, both two's
complement. Six words go in a beat at ``[40w+39:40w]``, so a row takes
``ceil(N/6)`` beats (``NKR_IB_ROW_BEATS``), and row l is sent in order of its
columns.

1.8 Conversions
---------------

A positive value ``Y * 2^y`` (Y a positive integer) is converted as follows,
with ``b = bitlen(Y)``.

*UF16 with bias B.* ``ex = y + b - 1 + B``. When ``ex > 31`` the code is
0xFFFF. When ``ex >= 1`` the code is ``ex * 2048 + rnd(Y, b - 12) - 2048``.
Otherwise it is ``rnd(Y, -(y + 10 + B))``. A code above 0xFFFF becomes
0xFFFF. A mantissa that rounds up to 4096 (or a denormal to 2048) moves into
the next exponent by this arithmetic.

*Scale format.* The 24-bit code ``{exp[23:18], mant[17:0]}`` has the value
``mant * 2^-exp``. ``mant = rnd(Y, b - 18)`` and, if that is 2^18, ``mant =
2^17`` and b + 1. Then ``exp = -(y + b - 18)``. ``exp < 0`` gives mant
``2^18 - 1`` and exp 0, and ``exp > 63`` gives zero.

For a float the value ``m_I * 2^e`` is used, ``Y = m_I`` and ``y = e``.

2. Bounds
=========

Both bounds below hold for every legal bundle, and the unit testbench checks
them on every bundle. D is rebuilt from the stream as
``D_lj = mu_lj * 2^(r_l + c_j)`` with ``r_l = -(F + 18 + gsh_l + wsh_l)``, and
``Gs = G + s*I`` with s from the noise of the tag beat as in section 1.3. A
bundle with WEIGHT_SAT set by the inverter is exempt, because its clamped row
exponents no longer describe D.

*Hermitian.* For ``l, j < Ke``, each of I and Q of ``D_lj - conj(D_jl)`` is at
most ``2^(r_l + c_j) + 2^(r_j + c_l)`` in magnitude. Both are roundings of one
float entry, each within half of its own LSB, so the bound has a factor of two
in hand.

*Residual.* For ``l, j < Ke``, with the complex modulus,

.. code-block:: text

    |(D * Gs - I)_lj| <= 2 * ( sum_k (2^(r_l + c_k) + 2^-16 * |D_lk|) * |Gs_kj|
                               + lo_j * |D_lj| )

where the sum runs over ``k < Ke``. The first term is one LSB of every mu in
row l weighted by the matrix, which covers the rounding of mu (at most 0.71
LSB). The second covers the elimination in W-bit floats, where each of the N
steps rounds every entry once to a relative error of at most 2^-21. The third
covers a clamped pivot, which inverts ``Gs`` with ``lo_j - delta_j`` added to
entry (j, j): ``lo_j = zt * 2^(2 p_j - 16)`` in ZF mode, ``lo_j = 2^(2 p_j -
16)`` in MMSE mode with s = 0, and ``lo_j = 0`` otherwise.

The first and third terms follow from the algorithm. The elimination term is
not derived for every input. Its coefficient was set from the study of
section 3, in which the largest residual over the bound without the leading
factor of two was 0.97, and the factor of two is the margin.

3. Numerics study
=================

The study program ``dv/numerics/nkr_numerics.c`` runs bundles through the
whole fixed-point chain, bit-exact to architecture sections 3.1 to 3.7 and to
section 1 of this document, and compares the detected symbols with a
double-precision receiver. It settled every width of section 1, and its
results below are for W = 24 and M = 20.

3.1 Cases
---------

Every bundle has 64 antennas, 24 pilot subcarriers with QPSK pilots (Q1.14)
under a Walsh cover of length 4, and 192 data REs of unit-power QPSK. The
channels are drawn as follows.

================  ============================================================
channel           draw
================  ============================================================
Rayleigh          independent unit complex Gaussian entries
Kronecker         receive correlation 0.5 between neighbours, exponential
                  transmit correlation set by bisection so that the Gram
                  matrix of the channel has the target condition number
                  (10, 20, 30 or 40 dB)
two identical     Rayleigh, with the estimate of layer 1 replaced by that of
                  layer 0 after estimation
zero antenna      Rayleigh, antenna 5 receives nothing
imbalance 30 dB   Rayleigh, the last layer 30 dB weaker
================  ============================================================

Complex Gaussian noise is added at the target SNR, defined per antenna
against the mean received signal power. The samples are then scaled so that
their RMS is the target level relative to 32767 (dBFS), rounded and saturated
to 16 bits. Estimation (section 3.2 of the architecture) gives h, R and dof,
the Gram matrix and the inverter follow, and the weights, detection with its
per-beat rounding, the bias and the block exponent of post give the output
symbols. The noise floor code is 0x0100 (0.25 input LSB squared) and the
thresholds are at their reset values unless stated.

The reference estimates h from the same 16-bit pilot samples without any
rounding, takes sigma^2 from the same sums, and inverts ``G + sigma^2 I`` (or
G for ZF) in double precision. The bias-free output error of a layer is the
mean over the data REs of ``|x - x_ref / mu_ref|^2``, where x is the symbol
that post puts out (its bias already applied) and ``mu_ref = 1 - sigma^2
D_ll`` for MMSE and 1 for ZF. It is given in dB of the layer's unit symbol
power, for the worst layer and the worst of 40 bundles. The SINR error is
``|10 log10(sinr_l) - 10 log10(sinr_ref)|`` over the layers whose reference
SINR is at most 30 dB.

3.2 Estimate scale
------------------

F must keep the estimates within 18 bits while leaving them as many bits as
possible. The study sets it from the mean power ``P_in`` of the received
samples, ``|y|^2`` averaged over antennas and REs in input LSB squared, which
the chip's power meter provides:

``F = min(6, max(1, floor(15 - log2(P_in) / 2)))``

This puts ``2^F * sqrt(P_in)`` between 2^14 and 2^15, so a single layer's
estimate has its RMS 9 to 12 dB below the 18-bit limit, room for the fading
peaks over 64 antennas. The rule gives F = 1 above -12 dBFS and F = 6 below
-36 dBFS, so the legal range of 1 to 6 covers inputs from -6 to -42 dBFS.
With F held at 2 instead, a single layer at -6 dBFS saturates its estimates
and the error rises to about -31 dB.

3.3 Output error
----------------

The tables of this section give the error at SNR 30 dB over the input levels
and channels, with F from the rule (the F column shows the value of the last
bundle). For MMSE at K = 16 the error is as follows.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      1    -81.1       -80.8       -72.2       -56.6       -39.3
-12     1    -79.3       -77.8       -70.9       -57.0       -39.8
-18     2    -78.7       -77.8       -71.7       -57.4       -42.5
-24     3    -75.2       -75.4       -68.4       -57.6       -41.1
-30     5    -74.4       -73.0       -68.5       -57.8       -38.8
-36     6    -70.0       -69.0       -64.5       -54.8       -40.5
-42     6    -64.4       -63.5       -56.9       -51.6       -37.7
======  ===  ==========  ==========  ==========  ==========  ==========

For ZF at K = 16 it is as follows.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      1    -81.3       -81.2       -72.6       -57.5       -38.9
-12     1    -78.7       -78.3       -70.2       -56.5       -40.8
-18     2    -78.2       -77.1       -71.7       -56.4       -40.6
-24     4    -74.5       -74.8       -67.2       -58.2       -40.8
-30     4    -74.6       -74.2       -68.1       -57.4       -42.0
-36     5    -70.2       -69.1       -64.0       -53.6       -40.6
-42     6    -64.7       -63.3       -58.0       -51.5       -38.8
======  ===  ==========  ==========  ==========  ==========  ==========

For MMSE at K = 8 it is as follows.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      1    -86.6       -81.4       -71.8       -59.1       -42.1
-12     1    -84.5       -80.6       -71.7       -56.1       -41.4
-18     2    -83.3       -80.0       -70.7       -59.7       -42.6
-24     4    -83.1       -80.5       -70.6       -59.1       -42.3
-30     5    -82.5       -78.8       -71.1       -57.7       -42.2
-36     6    -79.3       -75.9       -68.7       -56.9       -41.8
-42     6    -73.5       -72.1       -64.8       -54.0       -38.7
======  ===  ==========  ==========  ==========  ==========  ==========

For MMSE at K = 4 it is as follows.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      1    -86.9       -86.0       -72.1       -59.5       -40.7
-12     1    -85.3       -85.6       -69.0       -52.9       -36.4
-18     2    -84.6       -84.8       -70.4       -54.3       -37.3
-24     4    -85.0       -82.8       -70.3       -55.4       -39.0
-30     4    -85.3       -84.3       -71.2       -55.4       -38.3
-36     6    -84.9       -82.6       -68.9       -55.3       -39.7
-42     6    -80.8       -79.0       -68.6       -54.8       -36.8
======  ===  ==========  ==========  ==========  ==========  ==========

For MMSE at K = 1 the columns are five sets of Rayleigh draws, because a
single layer has no condition number.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      1    -91.7       -92.0       -91.2       -93.8       -91.0
-12     1    -93.6       -93.1       -92.6       -94.7       -94.2
-18     2    -93.7       -93.7       -92.8       -94.3       -92.8
-24     3    -93.4       -92.9       -93.5       -92.6       -92.7
-30     4    -91.8       -91.8       -92.7       -91.9       -92.3
-36     5    -93.3       -91.4       -93.0       -92.7       -94.1
-42     6    -92.0       -90.4       -92.3       -90.4       -89.6
======  ===  ==========  ==========  ==========  ==========  ==========

With F held at 2 or more, as the architecture allows, the top level fails.

======  ===  ==========  ==========  ==========  ==========  ==========
dBFS    F    Rayleigh    10 dB       20 dB       30 dB       40 dB
======  ===  ==========  ==========  ==========  ==========  ==========
-6      2    -33.7 s     -33.8 s     -31.3 s     -39.0 s     -34.3 s
-12     2    -94.7       -94.8       -93.1       -93.9       -94.2
-18     2    -93.7       -93.7       -92.8       -94.3       -92.8
-24     3    -93.4       -92.9       -93.5       -92.6       -92.7
-30     4    -91.8       -91.8       -92.7       -91.9       -92.3
-36     5    -93.3       -91.4       -93.0       -92.7       -94.1
-42     6    -92.0       -90.4       -92.3       -90.4       -89.6
======  ===  ==========  ==========  ==========  ==========  ==========

Up to a condition number of 30 dB the worst error over every level, K and
mode is -51.5 dB (ZF, K = 16, -42 dBFS), 6.5 dB inside the target of -45 dB.
At 40 dB the error is -36 to -43 dB, which is beyond the target range, and
comes mostly from the 20-bit mu (section 3.4).

3.4 Internal widths
-------------------

The first table below separates the error terms at K = 16. The estimate
column uses the rounded estimates in an otherwise exact receiver, the float D
column the inverter's W-bit result before rounding to mu, and the last three
the whole chain with M-bit mu.

====  ======  ======  ==========  ==========  ==========  ==========  ==========
mode  dBFS    cond    estimate    float D     M = 18      M = 20      M = 22
====  ======  ======  ==========  ==========  ==========  ==========  ==========
MMSE  -42     30      -51.4       -51.5       -43.1       -51.2       -51.3
MMSE  -42     40      -44.3       -43.9       -28.4       -39.5       -43.2
MMSE  -24     30      -63.3       -64.1       -47.8       -57.1       -62.2
MMSE  -24     40      -55.2       -54.3       -27.4       -40.2       -49.4
ZF    -42     30      -51.9       -51.9       -46.1       -50.4       -51.7
ZF    -42     40      -42.9       -42.8       -28.0       -39.9       -43.1
ZF    -24     30      -62.4       -62.2       -47.5       -57.6       -61.2
ZF    -24     40      -56.1       -53.8       -27.0       -39.9       -50.2
====  ======  ======  ==========  ==========  ==========  ==========  ==========

With M = 18, the width first planned, the chain misses -45 dB
at 30 dB (-43.1 dB), while M = 20 keeps at least 5 dB of margin at 30 dB in
every case. M = 20 is therefore used, at the cost of 20 x 18 multipliers in the array and 40-bit
words in the inverse stream (section 1.7). The second table sweeps the
internal mantissa width W at 40 dB, where the elimination is hardest.

====  ==========  ==========  ==========  ==========
W     float D     M = 20      M = 22      estimate
====  ==========  ==========  ==========  ==========
18    -25.7       -25.9       -25.8       -55.8
20    -35.7       -36.0       -35.8       -55.8
22    -48.2       -40.7       -45.5       -55.8
24    -54.8       -41.0       -49.4       -55.8
26    -55.7       -40.4       -50.2       -55.8
====  ==========  ==========  ==========  ==========

With W = 24 the float D stays within 2.5 dB of the estimate error in every
case of the study, while W = 22 loses 7 dB at 40 dB. The single Newton step
leaves a relative error of about 2^-17.5 in each pivot reciprocal, which only
moves the pivot, and the 10-bit exponents never saturate for a legal Gram
matrix.

3.5 SINR
--------

The SINR error stays at or below 0.02 dB against the target of 0.2 dB, as the
following table shows for Kronecker channels of 30 dB (Rayleigh for K = 1).

====  ====  ======  ==========  ==========  ==========  ==========
K     mode  dBFS    SNR 0       SNR 10      SNR 20      SNR 30
====  ====  ======  ==========  ==========  ==========  ==========
1     MMSE  -6      0.002       0.001       0.000       0.000
1     MMSE  -24     0.002       0.001       0.000       0.000
1     MMSE  -42     0.002       0.002       0.000       0.000
1     ZF    -6      0.002       0.001       0.000       0.000
1     ZF    -24     0.002       0.001       0.000       0.000
1     ZF    -42     0.002       0.001       0.000       0.000
4     MMSE  -6      0.001       0.001       0.002       0.004
4     MMSE  -24     0.002       0.002       0.002       0.005
4     MMSE  -42     0.002       0.002       0.005       0.010
4     ZF    -6      0.002       0.002       0.003       0.004
4     ZF    -24     0.002       0.002       0.003       0.005
4     ZF    -42     0.002       0.003       0.005       0.009
16    MMSE  -6      0.002       0.002       0.002       0.002
16    MMSE  -24     0.002       0.002       0.002       0.003
16    MMSE  -42     0.003       0.004       0.011       0.015
16    ZF    -6      0.002       0.002       0.002       0.002
16    ZF    -24     0.002       0.002       0.003       0.003
16    ZF    -42     0.003       0.004       0.010       0.020
====  ====  ======  ==========  ==========  ==========  ==========

3.6 Corner cases and flags
--------------------------

The following table gives the error and SINR error of the corner cases at SNR
20 dB, with the number of bundles out of 40 flagged ILL_COND or NEAR_SING.
For two identical users the twin layers are left out of the error.

================  ====  ====  ======  ==========  ==========  ==========  ========
case              K     mode  dBFS    error dB    SINR dB     flagged     F
================  ====  ====  ======  ==========  ==========  ==========  ========
two identical     4     MMSE  -6      -85.3       0.000       27          1
two identical     4     MMSE  -24     -85.0       0.000       18          3
two identical     4     MMSE  -42     -82.0       0.000       11          6
two identical     4     ZF    -6      -85.8       0.000       40          1
two identical     4     ZF    -24     -85.4       0.000       40          3
two identical     4     ZF    -42     -81.2       0.000       40          6
two identical     8     MMSE  -6      -85.4       0.002       31          1
two identical     8     MMSE  -24     -82.8       0.002       30          3
two identical     8     MMSE  -42     -73.9       0.003       30          6
two identical     8     ZF    -6      -86.1       0.002       40          1
two identical     8     ZF    -24     -83.0       0.002       40          3
two identical     8     ZF    -42     -72.6       0.003       40          6
two identical     16    MMSE  -6      -81.0       0.002       40          1
two identical     16    MMSE  -24     -76.0       0.002       40          3
two identical     16    MMSE  -42     -64.5       0.004       40          6
two identical     16    ZF    -6      -81.1       0.002       40          1
two identical     16    ZF    -24     -74.6       0.002       40          3
two identical     16    ZF    -42     -65.2       0.004       40          6
zero antenna      1     MMSE  -6      -90.0       0.000       0           1
zero antenna      1     MMSE  -24     -92.9       0.000       0           3
zero antenna      1     MMSE  -42     -91.2       0.000       0           6
zero antenna      1     ZF    -6      -91.2       0.000       0           1
zero antenna      1     ZF    -24     -94.1       0.000       0           3
zero antenna      1     ZF    -42     -90.8       0.000       0           6
zero antenna      4     MMSE  -6      -86.6       0.000       0           1
zero antenna      4     MMSE  -24     -85.1       0.000       0           3
zero antenna      4     MMSE  -42     -79.8       0.000       0           6
zero antenna      4     ZF    -6      -86.8       0.000       0           1
zero antenna      4     ZF    -24     -84.8       0.000       0           3
zero antenna      4     ZF    -42     -81.2       0.000       0           6
zero antenna      8     MMSE  -6      -87.1       0.002       0           1
zero antenna      8     MMSE  -24     -83.8       0.002       0           3
zero antenna      8     MMSE  -42     -74.5       0.003       0           6
zero antenna      8     ZF    -6      -86.8       0.002       0           1
zero antenna      8     ZF    -24     -83.1       0.002       0           3
zero antenna      8     ZF    -42     -73.5       0.003       0           6
zero antenna      16    MMSE  -6      -81.5       0.002       0           1
zero antenna      16    MMSE  -24     -76.6       0.002       0           3
zero antenna      16    MMSE  -42     -64.4       0.004       0           6
zero antenna      16    ZF    -6      -81.5       0.002       0           1
zero antenna      16    ZF    -24     -75.2       0.002       0           3
zero antenna      16    ZF    -42     -63.8       0.005       0           6
imbalance 30 dB   4     MMSE  -6      -60.3       0.002       0           1
imbalance 30 dB   4     MMSE  -24     -59.9       0.003       0           3
imbalance 30 dB   4     MMSE  -42     -51.0       0.006       0           6
imbalance 30 dB   4     ZF    -6      -63.9       0.002       0           1
imbalance 30 dB   4     ZF    -24     -61.4       0.003       0           3
imbalance 30 dB   4     ZF    -42     -51.2       0.007       0           6
imbalance 30 dB   8     MMSE  -6      -66.3       0.002       0           1
imbalance 30 dB   8     MMSE  -24     -60.3       0.004       0           3
imbalance 30 dB   8     MMSE  -42     -49.2       0.008       0           6
imbalance 30 dB   8     ZF    -6      -63.9       0.002       0           1
imbalance 30 dB   8     ZF    -24     -59.7       0.004       0           3
imbalance 30 dB   8     ZF    -42     -47.8       0.007       0           6
imbalance 30 dB   16    MMSE  -6      -68.0       0.002       0           1
imbalance 30 dB   16    MMSE  -24     -62.1       0.002       0           3
imbalance 30 dB   16    MMSE  -42     -47.6       0.008       0           6
imbalance 30 dB   16    ZF    -6      -68.9       0.002       0           1
imbalance 30 dB   16    ZF    -24     -62.3       0.002       0           3
imbalance 30 dB   16    ZF    -42     -48.4       0.009       0           6
================  ====  ====  ======  ==========  ==========  ==========  ========

Two identical users give a second pivot of about 2s in MMSE mode, right at
the reset threshold of 2.0, so only part of those bundles are flagged. The
following table counts the flagged bundles against ``cfg_mmse_thresh``.

====  ======  ==========  ==========  ==========
K     dBFS    2.0         3.0         4.0
====  ======  ==========  ==========  ==========
4     -6      17          40          40
4     -24     16          40          40
4     -42     16          40          40
8     -6      30          40          40
8     -24     29          40          40
8     -42     32          40          40
16    -6      40          40          40
16    -24     40          40          40
16    -42     40          40          40
====  ======  ==========  ==========  ==========

A threshold of 3.0 (0x0300) or more flags every such bundle in the study. ZF
flags every pair of identical users at the reset ``cfg_zf_thresh``. An
all-zero antenna leaves the error at the Rayleigh level and is never flagged.

Over every bundle of the study the largest residual is 0.97 of the bound of
section 2 without its factor of two, and the largest Hermitian deviation is
0.5 of its bound.

3.7 Reproduction
----------------

The results above are reproduced by ``make numerics``, which builds the study
with the bit-exact model ``dv/numerics/nkr_inv_ref.c`` and runs it with 40
bundles a case (about 12 minutes on one core). The option ``--quick`` runs 8
bundles a case, ``--mu`` and ``--width`` change M and W.

.. code-block:: text

    gcc -O2 -std=gnu11 -I. -o build/numerics/nkr_numerics \
        dv/numerics/nkr_numerics.c dv/numerics/nkr_inv_ref.c -lm
    build/numerics/nkr_numerics --trials 40
