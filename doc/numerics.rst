Numerics
========

This chapter fixes every arithmetic step of the engine bit for bit, so that the
reference model and the RTL produce identical outputs, log-sum-exp values and
status bits. Where a rule below differs from IEEE 754 it says so; everything
it does not mention follows IEEE 754 binary32 with round to nearest even.

Formats
-------

BF16 is sign, 8 exponent bits (bias 127) and 7 fraction bits. FP32 is IEEE
binary32. E4M3 is the OCP 8-bit format: sign, 4 exponent bits (bias 7), 3
fraction bits, no infinity, NaN encoded as ``S.1111.111``, largest finite
magnitude 448, subnormals ``0.fff * 2^-6``.

Subnormal numbers never take part in arithmetic:

* A BF16 operand with a zero exponent field and a non-zero fraction is read as
  a zero of the same sign (denormals are zero). So is a subnormal FP32
  ``scale`` in the descriptor.
* Every FP32 result is produced by the rounding rule below, which flushes
  results under the normal range to zero, so no FP32 value inside the engine
  is ever subnormal.

E4M3 inputs are converted to BF16 on arrival, exactly: every finite E4M3
value, subnormals included, is a normal BF16 number (or zero). An E4M3 NaN of
either sign becomes the canonical BF16 NaN ``0x7FC0``. The conversion is
lossless, so after it the engine only ever sees BF16.

Canonical NaN
   Every NaN produced by the engine is ``0x7FC00000`` in FP32 and ``0x7FC0``
   in BF16, whatever the NaN operands were.

Rounding rule (R32)
   An exact real result ``v`` becomes FP32 as follows. Round ``v`` to 24
   significant bits, nearest even, with an unbounded exponent. If the rounded
   magnitude is at least ``2^128`` the result is an infinity of the sign of
   ``v``. If it is below ``2^-126`` the result is a zero of the sign of ``v``.
   Otherwise it is the rounded value. Note that the flush happens after
   rounding to 24 bits, not after IEEE gradual underflow, so a value just
   below ``2^-126`` that IEEE would round up to ``2^-126`` is flushed here
   unless its 24-bit rounding already reaches ``2^-126``.

FP32 operations
---------------

``a (+) b``, ``a (-) b`` and ``a (*) b`` denote FP32 add, subtract and
multiply with the IEEE rules for infinities, NaN and signed zeros, and R32 for
finite results. An exact zero sum of operands of opposite sign is ``+0``.
The sum of two FP32 values whose magnitude is below ``2^-126`` is always exact
and is flushed, so ``(+)`` equals IEEE addition followed by a flush of
subnormal results. ``(*)`` does not equal IEEE multiplication followed by a
flush near ``2^-126``, because of the rounding order stated in R32.

Constants (FP32 bit patterns):

=========== ============== ===================
name        bits           value
=========== ============== ===================
``LOG2E``   ``0x3FB8AA3B`` log2(e)
``LN2``     ``0x3F317218`` ln(2)
``TWO``     ``0x40000000`` 2.0
=========== ============== ===================

Dot4
----

Both arrays and their checksum columns reduce four products at a time with one
fused operation, ``dot4``, which takes four exact products and returns one FP32
value.

Products
   A product of a BF16 ``a`` and a BF16 ``b`` has a 16-bit integer significand
   (the two 8-bit significands with their hidden bits multiplied), so it is
   exact. A product of a BF16 ``a`` and a P16 value (see `Softmax`_) has a
   24-bit significand and is also exact. A product of a BF16 and an FP32 value
   (checksum columns only) is first rounded to FP32 with R32. Each product is
   written ``(-1)^s * M * 2^e`` with an integer significand ``M`` of ``W``
   bits (``W`` is 16, 24 or 24 respectively) or is zero, infinite or NaN.
   A product is NaN if an operand is NaN, or if one operand is infinite and
   the other is zero. It is infinite if an operand is infinite and it is not
   NaN. A zero operand (including a BF16 denormal) gives a zero product.
   ``M`` is the exact product of the operands' integer significands (hidden
   bit included) and is not normalized: a BF16 times BF16 product has
   ``M = ma * mb`` with ``128 <= ma, mb <= 255``, so ``M`` has 15 or 16 bits,
   and ``e = ea + eb - 14`` with ``ea``, ``eb`` the unbiased exponents. For a
   product rounded to FP32, ``M`` is the 24-bit significand of the rounded
   value.

Specials
   If any product is NaN, or products of both infinite signs occur, the result
   is NaN. Otherwise, if any product is infinite, the result is that infinity.

Alignment
   Otherwise let ``emax`` be the largest ``e`` among the non-zero products. A
   non-zero product contributes the integer
   ``A = floor(M * 2^G / 2^(emax - e))`` with sign ``s``, where ``G = 8``
   guard bits; the floor truncates the magnitude, so a product far below the
   largest contributes zero. The signed sum ``S`` of the four contributions
   is exact.

Result
   If every product is zero, or ``S = 0``, the result is ``+0``. Otherwise the
   result is ``R32(S * 2^(emax - G))``.

The truncation in the alignment loses less than ``3 * 2^(emax - G)``, which
is at most ``3 * 2^(2 - W - G)`` times the largest product magnitude. The
checksum tolerances below include it.

Score PE
--------

A score PE computes one score ``s = q . k`` for one query row and one key of
the tile, ``d`` elements long. In cycle ``t`` (``t = 0 .. d/4 - 1``) it takes
elements ``4t .. 4t+3`` of both operands, forms ``T_t = dot4`` of their four
BF16 products, and adds it into one of two partial sums::

    acc[0] = acc[1] = +0
    for t in 0 .. d/4 - 1:
        acc[t mod 2] = acc[t mod 2] (+) T_t
    s = acc[0] (+) acc[1]

``d/4`` is even for every supported ``d``, so each partial sum receives ``d/8``
terms. The two partial sums exist because an FP32 add cannot close in one
cycle at the target clock; the order above is part of the definition.

Softmax
-------

The softmax works in the log2 domain. Per job, ``c = scale (*) LOG2E`` where
``scale`` is the FP32 value from the descriptor. Per score of row ``i`` and
key ``j``:

1. ``x = s (*) c``. With the bias stream, ``x = (s (*) c) (+) (b (*) LOG2E)``
   where ``b`` is the BF16 bias element.
2. Masking: if key ``j`` is at or beyond the key length, or the causal mask is
   on and ``j > i + offset`` (positions counted from the first row and key of
   the head, ``offset`` signed), then ``x = -inf``. A masked position is
   ``-inf`` even where ``s`` or ``b`` is NaN.
3. ``-0`` is replaced by ``+0``.

Each sub-block row carries ``m`` (running maximum, FP32) and ``l`` (running
sum, FP32). The first slice of a sub-block in a query block starts from
``m_old = -inf`` and ``l_old = +0`` without reading any state. Per slice and
row, over the 16 keys of the tile:

4. ``m_new = max(m_old, x_0, .., x_15)``. The result is NaN if any operand is
   NaN. Zeros are never negative here, so the maximum is unique in value.
5. ``p_j = exp2(x_j (-) m_new)``, with one exception: if ``m_new = -inf`` then
   ``p_j = +0``.
6. ``alpha = exp2(m_old (-) m_new)``, with one exception: if
   ``m_new = -inf`` then ``alpha = +0``.
7. ``P16``: each ``p_j`` is rounded to 16 significant bits, nearest even
   (fraction bits 7 to 0 cleared, with the carry into the exponent where the
   rounding overflows the fraction). NaN stays canonical NaN. ``p_j`` is never
   negative and never above 1, so P16 needs no overflow rule.
8. ``l_new = (alpha (*) l_old) (+) sum16(P16_0 .. P16_15)``.

``sum16`` is a fixed tree of FP32 adds::

    a_k = P16_2k (+) P16_2k+1       k = 0 .. 7
    b_k = a_2k (+) a_2k+1           k = 0 .. 3
    c_k = b_2k (+) b_2k+1           k = 0 .. 1
    sum16 = c_0 (+) c_1

Because ``x_j <= m_new``, every argument of exp2 in steps 5 and 6 is at most
zero, or NaN, or ``-inf``. Some worked cases:

* A row whose keys have all been masked so far keeps ``m = -inf``, ``l = +0``
  and ``O = +0``: steps 5 and 6 give zero, and ``alpha (*) 0 = 0``.
* A row whose new maximum is 130 binades above the old one gets
  ``alpha = exp2(-130) = +0`` (flushed), so the old ``l`` and ``O`` are
  dropped entirely.
* A row with a score of ``+inf`` gets ``m_new = +inf``, and
  ``+inf (-) +inf`` is NaN, so the row becomes NaN.

Exp2
----

``exp2(y)`` for an FP32 ``y``:

* NaN gives canonical NaN. ``-inf``, and every ``y < -127``, give ``+0``.
  ``+inf``, and every ``y >= 128``, give ``+inf``. ``+0`` and ``-0`` give
  exactly 1.0.
* Otherwise ``y`` is converted to a fixed-point integer with ``F = 26``
  fraction bits, truncating the magnitude:
  ``Y = sign(y) * floor(|y| * 2^26)``.
* ``n = floor(Y / 2^26)`` (an arithmetic shift), ``f = Y - n * 2^26``
  (``0 <= f < 2^26``), ``i = floor(f / 2^19)`` (7 bits), ``r = f mod 2^19``
  (19 bits, ``r * 2^-26 < 2^-7``).
* Table: ``EXP2_TAB[i] = floor(2^(i/128) * 2^26 + 1/2)`` for ``i = 0 .. 127``
  (27-bit values from ``0x4000000`` to ``0x7F4F08B``).
* Polynomial, a degree-2 Taylor expansion of ``2^(r * 2^-26)`` with constants
  ``C1 = floor(ln2 * 2^26 + 1/2) = 46516320`` and
  ``C2 = floor(ln2^2 / 2 * 2^26 + 1/2) = 16121328``::

      t1   = floor(r * C2 / 2^26)
      u    = C1 + t1
      v    = floor(r * u / 2^26)
      poly = 2^26 + v

* ``M = EXP2_TAB[i] * poly`` (scale ``2^-52``, so ``2^52 <= M < 2^54``).
  If ``M >= 2^53`` the significand is ``M`` rounded at bit 30 and the
  exponent is ``n + 1``; otherwise ``M`` is rounded at bit 29 and the exponent
  is ``n``. Rounding keeps 24 bits, nearest even (guard bit and sticky of the
  bits below). A rounding carry to ``2^24`` halves the significand and adds
  one to the exponent.
* An exponent below -126 gives ``+0``; above 127 gives ``+inf``.

Error budget. Truncating ``y`` costs at most ``ln2 * 2^-26`` relative, the
table entries ``2^-27`` relative, the Taylor remainder
``(2^-7 ln2)^3 / 6 < 2^-25.2``, the two floors of the polynomial ``2^-26``,
and the final rounding ``2^-24``. Their sum is below ``2^-22.9``, inside the
``2^-21`` target. A dense sweep of ``[-126, 0]`` in the model measured
``2^-23.2`` at worst; the model's test repeats that measurement.

Output PE
---------

An output PE computes the new output of one row and one column ``c`` over the
16 keys of a tile, four keys at a time::

    base = alpha (*) O_old[c]         (+0 in the first slice of a sub-block)
    T_g  = dot4(P16[4g .. 4g+3] x V[4g .. 4g+3][c])      g = 0 .. 3
    O_new[c] = (((base (+) T_0) (+) T_1) (+) T_2) (+) T_3

The products are BF16 ``V`` times ``P16``, exact with ``W = 24``. Masked
keys of an active tile take part with ``P16 = 0``, so a NaN or an infinity in
their ``V`` row still makes the output NaN (``0 * inf`` is NaN). A PE
alternates between two columns cycle by cycle, so the add chain of one column
has two cycles per step; this does not change the order above.

Normalizer
----------

Per row, from the final ``m``, ``l`` and ``O``:

* If ``m`` or ``l`` is NaN, every output element of the row is canonical NaN
  and the log-sum-exp is canonical NaN.
* Otherwise, if ``l = 0``, the row is fully masked: every output element is
  ``+0`` and the log-sum-exp is ``-inf``.
* Otherwise ``out[c] = O[c] (*) recip(l)``, and the log-sum-exp is
  ``(m (+) lg(l)) (*) LN2``.

BF16 output rounds each FP32 ``out[c]`` to BF16, nearest even, with
overflow to infinity and NaN to canonical NaN. FP32 output writes ``out[c]``
as it is.

Reciprocal
   Write ``l = L * 2^E`` with ``1 <= L < 2`` and ``f`` the 23-bit fraction
   field of ``l``. The seed is ``r_0 = RECIP_SEED[f >> 16] * 2^-16`` with
   ``RECIP_SEED[i] = floor(2^16 / (1 + (2i + 1)/256) + 1/2)``, ``i = 0 .. 127``.
   Two Newton steps follow, in FP32 on the significand ``L``::

       t = L (*) r_k
       e = TWO (-) t
       r_k+1 = r_k (*) e

   ``recip(l) = r_2 * 2^-E``, an exact scaling (``l`` is at least 1 in any
   row that has seen a key, so no flush can occur). The residual
   ``|L * r_2 - 1|``, measured over every significand, is at most
   ``2^-22.69``.
   An infinite ``l`` cannot arise for any supported key length; should it,
   ``recip`` is ``+0``.

Log2
   With ``f`` as above, ``i = f >> 16`` and ``D = f mod 2^16``::

       DL = floor(D * LOG_RC[i] / 2^23)
       a  = K2 - floor(DL * K3 / 2^30)
       b  = K1 - floor(DL * a / 2^30)
       g  = floor(DL * b / 2^30)
       LG = E * 2^30 + LOG_TAB[i] + g

   with ``LOG_RC[i] = floor(2^30 / (1 + i/128) + 1/2)``,
   ``LOG_TAB[i] = floor(log2(1 + i/128) * 2^30 + 1/2)``,
   ``K1 = 1549082005``, ``K2 = 774541002``, ``K3 = 516360668``
   (``2^30/ln2``, ``2^30/(2 ln2)``, ``2^30/(3 ln2)``, rounded half up).
   ``lg(l) = R32(LG * 2^-30)``. The fixed-point part is within ``2^-28``
   of ``log2 l``. ``LG`` is never negative because ``E >= 0``.

Output bound
------------

Output ``(i, c)`` is within
``2^-8 * max(sum_j p_j |V_jc|, 2^-24 * sum_j p_j max_c' |V_jc'|)``, and never
less than ``2^-125``, of FP64 attention on the same quantized inputs, with
``p_j`` the row's FP64 probabilities, for every row whose ``E_s``
(Log-sum-exp bound) is below ``2^-11``. Other rows have no bound.

Log-sum-exp bound
-----------------

The log-sum-exp of a row is measured against the FP64 reference on the same
quantized inputs, as the output is, with ``lse_ref = ln sum_j exp(x_j)``
over the row's unmasked keys and ``x_j = scale * (q . k_j) + b_j``. A row
passes when::

    |lse (-) lse_ref| <= 1.25 * (E_s + E_l + E_n)

with ``u = 2^-24``, ``T`` the key tiles of the head, ``N`` the row's
unmasked keys, ``A`` the largest ``sum_k |q_k K_jk|`` and ``X`` the largest
``(|s_j * scale| + |b_j|) * log2(e)`` over them:

========= ================================================ ==========================
term      value                                            source
========= ================================================ ==========================
``E_s``   ``|scale| (d/8 + 14) u A + 8 ln2 u X``           scores and exponents
``E_l``   ``2^-16 + (T + 1) 2^-22.9 + (6T + 4) u +         running sum ``l``
          N 2^-126``
``E_n``   ``ln2 2^-28 + u ln N + 3u |lse_ref|``            normalizer
========= ================================================ ==========================

A fully masked row must read ``-inf`` exactly. A job with a NaN or an
infinity among its results has no bound, as for the output.

The engine returns ``ln2 * (m + log2 l)``. The identity
``log2 sum_j 2^y_j = m + log2 sum_j 2^(y_j - m)`` holds for every ``m``,
so the running maximum adds no error of its own, and only the exponents,
the exponentials and the last steps do:

* Each score is within ``(d/8 + 14) u`` of its own ``sum_k |q_k K_jk|``
  (dot4 truncation, rounding and partial sums, as in the Tolerance
  derivation). The roundings of ``c`` (with that of ``LOG2E``) and of the
  product add ``3u |s_j c|``, and with a bias the bias product adds
  ``2u |b_j log2(e)|`` and the add ``u X``, so ``4u X`` covers them. A change of one exponent moves the
  log-sum-exp by ``p_j`` times the change, so the largest change bounds it.
* ``x (-) m`` rounds by ``u |x - m|``, which changes ``p`` by
  ``ln2 u |x - m|`` relative, at most ``2 ln2 u X`` over the row. The
  ``alpha`` subtractions telescope over the tiles to the same amount. With
  the first item that gives ``E_s``.
* ``P16`` rounds each ``p`` by ``2^-16`` relative, and each ``exp2`` is
  within ``2^-22.9`` (Exp2, error budget), once for the ``p`` of a key and
  once per tile for ``alpha``. ``sum16`` adds ``4u`` and the multiply and
  add of step 8 ``2u`` per tile, and every ``p`` that flushes loses less
  than ``2^-126`` of an ``l`` that is at least 1. A relative error ``e`` of
  ``l`` moves ``ln l`` by ``e``, which gives ``E_l``.
* The fixed-point ``log2`` is within ``2^-28``, its rounding within
  ``u log2 l``, and the add and the multiply by ``LN2``, with the rounding
  of the constant, within ``3u |lse|``. That is ``E_n``.

Every term is first order. The largest relative error, that of ``l``,
stays below ``2^-10`` up to 16,384 keys, so the second-order terms are far
below the quarter that the factor 1.25 adds. For example, a row of 120 keys
at ``d = 64`` has a bound of at least ``1.25 * 2^-16``, about ``1.9e-5``,
so a log-sum-exp near 5.2 that moves by four ulps (``1.9e-6``) is within a
tenth of it.

``make model-test`` checks the bound on the model's runs in
``test_accuracy``. The worst errors were 0.023 of the bound for the
Gaussian job at ``d = 64`` and 0.017 at ``d = 128`` (256 rows, 1,024 keys),
0.029 and 0.025 for a causal job with a bias plane and 2,048 keys at ``d``
of 32 and 128, whose first eight rows are fully masked and read ``-inf``, and
0.126 for the design review's directed row. The bound is loose because
every term is taken at its worst. It is there to tell a rounding difference
from a corruption, not to measure the engine's accuracy.

Tables
------

The four tables (``EXP2_TAB``, ``RECIP_SEED``, ``LOG_RC``, ``LOG_TAB``) are
defined by the formulas above. ``scripts/gen_tables.py`` evaluates them with
exact integer arithmetic and writes ``rtl/include/rzf_tables.vh``; the model
evaluates the same formulas independently.

Tile checksums
--------------

The read DMA computes per tile, on arrival and from the BF16 values:

* ``ksum[k]``, the sum of ``K[0][k] .. K[15][k]``, and ``kabs[k]``, the sum
  of their magnitudes, for every ``k < d``,
* ``vsum[j]`` and ``vabs[j]``, the sums of row ``j`` of V and of its absolute
  values, for every key ``j`` of the tile.

Keys beyond the key length are zero rows and contribute zero. ``ksum`` and
``kabs`` are FP32 additions ``(+)`` of the keys in the order in which they
arrive. ``vsum`` and ``vabs`` are ``sum16`` over each 16-element chunk,
followed by ``(+)`` of the chunk sums in the order in which the chunks
arrive. Beats of different keys, and the two bursts of a row split at a
4 KiB boundary, can arrive in any order, so the bits of a tile sum are not
fixed. Nothing observable depends on them: the tolerances below hold for
every order, so a fault-free slice passes whatever the order, and a check
can only fail through a fault. The reference model sums in key order
(``sum16`` for ``ksum`` and ``kabs``, ``sum16`` per 16-element chunk and then
the chunk sums in order for ``vsum`` and ``vabs``).

A tile-sum add whose exact result is non-zero but returns zero, because the
result lies below ``2^-126`` and is flushed, sets the tile's flush flag: the
K tile's flag for an add of ``ksum`` or ``kabs``, the V tile's flag for an
add of ``vsum`` or ``vabs`` (``sum16`` steps included). Such a flush loses
up to ``2^-126`` before the checksum column multiplies the sum by ``q`` or
``P16``, so no absolute term can cover it. The flags depend on the order of
the adds, so the design and the model may flag different tiles. That is
harmless, because a fault-free check passes whether it is made or skipped.

Score checksum
--------------

The score array's two checksum columns compute, for each row of a slice and
with the schedule of the score PE, ``cs = q . ksum`` and ``ca = |q| . kabs``,
where each product of a BF16 and an FP32 element is rounded with R32 before
dot4 (``W = 24``). The checker sums the row's 16 scores with ``sum16`` into
``ss``. The row passes when::

    |ss (-) cs| <= (ca (*) 2^-17) (+) 2^-116

When the tolerance is finite and ``ss`` is an infinity, the comparison uses
the largest finite FP32 value of the same sign, ``+-(2^128 - 2^104)``, in
place of ``ss``. Near the top of the exponent range ``sum16`` and ``cs``
round differently, so a fault-free ``ss`` can overflow while ``cs`` and
``ca`` stay finite (False-alarm stress, Straddling rows). A fault that
drives ``ss`` to infinity still fails unless ``cs`` lies within the
tolerance of the largest finite value.

Output checksum
---------------

Each row keeps ``C`` and ``A`` beside ``m`` and ``l``: the observed sum and
absolute sum of the row's committed ``O``. A first slice starts from
``C = A = +0``. The checksum column of the output array computes, with the
schedule of the output PE and products rounded with R32::

    Cx = (((alpha (*) C (+) U_0) (+) U_1) (+) U_2) (+) U_3,  U_g = dot4(P16 x vsum)
    Ax = (((alpha (*) A (+) V_0) (+) V_1) (+) V_2) (+) V_3,  V_g = dot4(P16 x vabs)

The checker sums the new row of ``O`` into ``So`` and its absolute values into
``Sa`` (``sum16`` per chunk, then the chunk sums in order). The row passes
when::

    |So (-) Cx| <= (Ax (*) 2^-17) (+) 2^-116

As in the score check, an infinite ``So`` under a finite tolerance is
replaced by the largest finite FP32 value of its sign before the
subtraction. ``C`` still takes ``So`` as summed. An infinite ``So`` comes
with an infinite ``Sa``, because ``Sa`` adds the magnitudes of the same
values in the same order, so the next slice's and the drain's tolerances
are not finite and no further rule is needed.

After a passing check the slice commits ``C = So`` and ``A = Sa``, so the
tolerance always covers one slice's rounding, however long the sequence.
Rescaling ``C`` and ``A`` uses the same ``alpha`` register as ``O``.

Tolerance derivation
   Let ``u = 2^-24``. For a score row, every rounding on the way from the
   products to ``ss`` and to ``cs`` is bounded relative to
   ``A = sum_j sum_k |q_k| |K_jk|``: dot4 truncation ``12u``, dot4 rounding
   and partial sums ``(d/8 + 2) u``, ``sum16`` of the scores ``4u``, the key
   sums ``15u`` (sixteen terms in any order), the checksum products ``u``,
   their own dot4 and partial sums ``(d/8 + 2) u`` and the subtraction of the
   check ``u``. That totals ``(37 + d/4) u`` to first order, and ``ca``
   underestimates ``A`` by at most ``31u`` relative.

   The output row is bounded relative to
   ``M = alpha * A_old + sum_j P16_j * vabs_j``. On the observed side each
   element of ``O`` carries the multiply by ``alpha``, one rounding per dot4
   and the four adds of the output PE (``6u``, dot4 truncation being below
   ``0.1u`` at ``W = 24``), and ``So`` adds the row sum, ``sum16`` per chunk
   and then ``d/16 - 1`` chunk adds, ``(3 + d/16) u``. On the expected side
   ``C`` carries the previous slice's row sum and ``vsum`` its own row sums
   (``(3 + d/16) u`` together, because they scale disjoint parts of ``M``),
   and the multiply, the rounded products, the dot4 rounding and the four
   adds of the checksum column give ``7u``. With the subtraction that is at
   most ``(20 + d/8) u``, counting every term against the whole of ``M``.
   The order of the chunk sums does not change it, because a recursive sum
   of ``n`` terms in any order is within ``(n - 1) u`` of the sum of their
   magnitudes.

   ================ ========= ========= ========= ========= =========
   ``d``            32        64        96        112       128
   ================ ========= ========= ========= ========= =========
   score check      ``45u``   ``53u``   ``61u``   ``65u``   ``69u``
   output check     ``24u``   ``28u``   ``32u``   ``34u``   ``36u``
   ================ ========= ========= ========= ========= =========

   (``d`` of 48 and 80 lie between their neighbours.) The relative term
   ``2^-17 = 128u`` covers every fault-free row with a factor of at least
   1.8 (score check at ``d = 128``) and 3.5 (output check).

   Every flush to zero loses less than ``2^-126``, and that only for a value
   just below ``2^-126``. The absolute term has to cover the sum of these
   losses over one check, so we count the flushes that can happen together.
   An output row has at most ``6d + 8`` places where a value can flush (five
   terms of each element, the chunk adds and the checksum column), 776 at
   ``d = 128``.

   A score row has more places, but not all of them can flush in one row. In
   a partial sum, step ``t`` adds ``T_t`` to ``acc``. If the dot4 result
   ``T_t`` flushes, it is ``+0`` and the add is exact. If it does not, only
   the add can flush. Each step therefore loses at most once, and the first
   step of each partial sum, which adds to ``+0``, not at all. A score loses
   at most ``d/4 + 1`` times (its ``d/4`` steps and the final add of the two
   partial sums), and ``sum16`` at most 15 times. A step of ``cs`` has four
   rounded products, a dot4 and an add. If all four products flush, the dot4
   and the add are exact. If three flush, the dot4 returns the fourth product
   exactly and only the add can lose. With two or fewer flushed products
   either the dot4 or the add loses, not both. A step of ``cs`` loses at most
   four times, and ``cs`` at most ``d + 1`` times with its final add. The
   tolerance itself can lose once more, where ``ca (*) 2^-17`` flushes. In
   all

   ======================= ================== ============ ============
   row                     places             ``d = 112``  ``d = 128``
   ======================= ================== ============ ============
   score (``ss``, ``cs``)  ``5d + 33``        593          673
   output (``So``, ``Cx``) ``6d + 9``         681          777
   ======================= ================== ============ ============

   Both stay below ``2^10`` for every ``d`` up to 128 (the score row up to
   ``d = 198``), so the losses stay below ``2^10 * 2^-126 = 2^-116``, the
   absolute term, with no wider term needed. The flushes of ``ca`` lower the
   tolerance by less than ``(d + 1) * 2^-143``, and the second-order terms of
   the relative part are smaller still. Both fit in the 351 unused places of
   the score count. Note that the score count only holds because a flushed
   value is exactly zero. A fault-free row that loses close to ``2^-126`` at
   every dot4 of every score loses ``4d * 2^-126``, and the stress run below
   builds that row (``flush``).

Non-finite values
   A Q row, or a K/V tile, is flagged when it holds a NaN or an infinity
   (the read DMA flags tiles in the slot's flag word, and the score array
   flags Q rows from the elements it reads). The score comparison of a row is
   skipped when its Q row or the K tile is flagged, and the output comparison
   when the K tile or the V tile is flagged, or wherever the tolerance is not
   finite. The flush flags of Tile checksums skip in the same way, but each
   only its own check: a K tile's flush flag the score comparison, a V tile's
   flush flag the output comparison. A flagged Q row needs no rule of its own in the output
   comparison: it either makes ``Ax`` non-finite or leaves ``O``, ``C`` and
   ``A`` of the row exactly zero, which passes. The
   job's NaN and overflow status come from the written outputs as the
   Interface chapter says, not from skipped checks. Where the tolerance is
   finite but the difference is not, the check fails, because finite inputs
   cannot produce that without a fault.

Drain check
-----------

The normalizer checks the final ``O`` of every row it writes before the
row's output is formed. It sums the ``d`` values of the row as it reads them
for the drain, with the output array's order (``sum16`` per 16-column chunk,
the first chunk taken as it is, then the chunk sums in order), into ``S``,
and reads ``C`` and ``A`` of the row from the row state. The row passes
when::

    |S (-) C| <= (A (*) 2^-17) (+) 2^-116

that is, the comparison of the output checksum with ``S`` in place of
``So``, ``C`` in place of ``Cx`` and ``A`` in place of ``Ax``. It is skipped
where the tolerance is not finite, and a non-finite difference under a
finite tolerance fails. Rows at or beyond ``drn_rows`` and empty drains are
not checked.

Without a fault ``S`` equals ``C`` bit for bit: the last slice that
committed the row wrote ``C = So``, and ``So`` is the same sum, in the same
order, of the same ``O`` values that the drain reads. The difference is then
``+0``, which passes any tolerance, so a fault-free drain never fails. A
non-finite ``C`` needs no rule of its own: ``So`` is infinite or NaN only if
an element of the row is, or the sum overflows, and in each case ``Sa``, and
with it ``A`` and the tolerance, is not finite either. The tolerance is
therefore not needed for rounding. It is there so that the drain check is of
the same class as the slice checks and shares their skip rule, and the model
computes it with the same function (``drain_check`` beside ``output_check``).

False-alarm stress
------------------

``make model-stress`` drives a million checks through the model's score,
output and drain check arithmetic without faults, with inputs built to
approach the tolerances. It reports every failing check as a false alarm,
with its inputs, and the worst margin, the observed difference as a fraction
of the tolerance, and it fails when any check fails. Checks skipped by a
tile flush flag are counted apart, with the margin that the skipped
comparison would have had. ``test_stress`` runs a few thousand of the same
checks in the model's test suite, with one test of its own for each family
that needs the rules for an overflowed observed sum and for flushed tile
sums. The inputs rotate over every supported ``d`` and are:

* keys and ``V`` rows in cancelling pairs, ``V`` and ``O`` spanning
  ``2^-60`` to ``2^60``, scores near the top and the bottom of the exponent
  range, a new row maximum 130 binades up (``alpha`` flushed or just above
  the flush), ``P16 x V`` products below ``2^-126``, and rows through 64
  tiles with the real softmax and ``C`` and ``A`` carried from slice to
  slice,
* a score row whose every dot4 flushes (``flush``), and one in which three
  of the four products of every dot4 of the checksum column flush as well,
  with the opposite sign (``flush_max``),
* ``V`` rows whose every pair of elements sums to just below ``2^-126``, so
  that each key's ``vsum`` flushes ``d/2`` times (``vsum_flush``),
* score rows whose exact sum lies between ``2^128 - 80 * 2^100`` and
  ``2^128 + 15 * 2^100``, or the same around ``-2^128`` (``straddle``).
  Each key's score is split into three 8-bit digits in three columns, so
  every product, key sum and checksum product is exact, and all terms of a
  row have one sign, so ``ca`` equals ``cs`` up to its own roundings. Some
  of these rows also run as whole model jobs, with and without a bias plane,
* output rows whose exact sum lies between ``2^128 - 80 * 2^100`` and
  ``2^128 + 48 * 2^100``, with every ``P16`` and ``V`` element positive
  (also ``straddle``),
* keys in pairs whose sums lie just below ``2^-126``, against ``q``
  elements of ``2^100`` to ``2^126`` (``ksum_flush``).

A run of ``make model-stress`` (seed 1) made 1,000,128 checks and found no
false alarm. It took 248 s on a loaded machine, against 12 s for a run of
100,000 checks (``STRESS_CHECKS=100000``). Of them 69,730 were skipped for a tolerance that was not
finite, all of them rows at the top of the exponent range, and 64,000 for a
tile flush flag. A margin in parentheses is that of the comparisons that the
flush flag skipped.

======================================= ========= ======= ============ ============
inputs                                  checks    skipped false alarms worst margin
======================================= ========= ======= ============ ============
score, ``straddle``                     37,630    14,594  0            0.023
score and output in jobs, ``straddle``  5,667     861     0            not measured
score, ``ksum_flush``                   0         26,112  0            (39.0)
score, ``flush_max``                    26,112    0       0            0.589
score, ``flush``                        26,368    0       0            0.465
score, other inputs                     213,440   20,544  0            0.043
output, ``straddle``                    20,415    16,961  0            0.0078
output, ``vsum_flush``                  0         37,376  0            (0.992)
output, other inputs                    289,536   512     0            0.041
drain, every input                      247,230   16,770  0            0
======================================= ========= ======= ============ ============

The checks column counts the checks that were made, the skipped column the
others. The 512 skipped checks among the other output inputs are rows with
``P16 x V`` products below ``2^-126``, whose ``V`` elements of ``2^-120``
to ``2^-100`` can cancel in a row sum to below ``2^-126`` and set the V
tile's flush flag.

Straddling rows
   Near the top of the exponent range ``ss`` and ``cs`` round differently,
   so ``ss`` can overflow to infinity while ``cs`` and ``ca`` stay just
   finite. The row we use as an example has ``q`` elements ``2^62``,
   ``2^54`` and ``2^47`` in columns 0 to 2, and keys whose scores are, in
   units of ``2^102``, ``2^22 + 1`` for keys 0 to 4, 6 and 8 to 10, ``2^22``
   for keys 5, 7 and 11 and ``2^22 - 3`` for keys 12 to 15. The exact sum is
   ``2^128 - 3 * 2^102``, just below the point at which FP32 overflows
   (``2^128 - 2^103``). ``sum16`` rounds two of its adds up (``b_2`` from
   ``2^24 + 3`` to ``2^24 + 4`` units and ``c_0`` from ``2^25 + 6`` to
   ``2^25 + 8`` units), so its last add reaches ``2^128``, while ``cs`` and
   ``ca`` round the exact sum once, to ``2^128 - 2^104``. Compared as it is,
   the infinite ``ss`` would fail under a finite tolerance, and straddling
   rows would fail that way at every ``d`` and with either sign, about one
   checked row in sixteen. Taken as ``2^128 - 2^104``, as Score checksum
   says, the example row's difference is zero. A bias plane changes
   nothing, because the bias enters ``x`` after the check. The output check
   meets the same case less often. In one output row at ``d = 32`` the exact
   sum is ``2^128 - 10.5 * 2^100``, and the two chunk sums of ``So`` add to
   infinity while ``Cx`` and ``Ax`` stay finite.

Key sums that flush
   The key sums are ``(+)`` sums, which flush, and the checksum column
   multiplies them by ``q`` only afterwards. A flush in ``ksum[k]`` can
   therefore cost ``|q_k| * 2^-126`` rather than ``2^-126``, and the
   Tolerance derivation counts no such place. With ``q_0 = 2^120``,
   ``K[0][0] = 1.5 * 2^-126``, ``K[1][0] = -2^-126`` and every other element
   zero, ``ksum[0]`` flushes to zero, so ``cs = 0`` while ``ss = 2^-7``,
   against a tolerance of about ``3 * 10^-7``. The add that flushes sets the
   K tile's flush flag, so the row is skipped. Every ``ksum_flush`` tile of
   the run set the flag, and the skipped comparisons would have reached 39
   times their tolerance.

The top-level cases ``score_sum_straddle``, ``score_sum_straddle_neg_bias``
and ``score_ksum_flush`` carry such rows. The model passes the two
straddling rows and skips the row with the flushed key sum, so the testbench
flow runs all three, and the design must raise no event in them.

A run of 1,000,192 ``flush`` and ``flush_max`` checks at ``d`` of 112 and
128 (``rzf_stress.py --scenarios flush,flush_max --head-dims 112,128``, seed
1) found no false alarm. Its worst margins were 0.467 for ``flush`` and 0.589
for ``flush_max`` (``d = 128``), inside what the flush count of the Tolerance
derivation allows at ``d = 128`` (673 of 1,024 places). The output row's count, ``6d + 8``, leaves
out the adds of ``vsum`` itself. A flush in one of them sets the V tile's
flush flag, so such a row is skipped rather than covered by the absolute
term. In ``vsum_flush`` every key's ``vsum`` flushes at ``d/2`` adds. The
skipped comparisons reach 0.992 of the tolerance, and stay below 1 only
because a sum of two BF16 values that lies below ``2^-126`` is at most
``127/128 * 2^-126``.
