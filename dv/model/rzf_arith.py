"""Bit-exact arithmetic of the engine, as fixed by the Numerics chapter."""

from decimal import Decimal, localcontext
from fractions import Fraction

import numpy as np

# Bit patterns
F32_NAN = 0x7FC00000
F32_POS_INF = 0x7F800000
F32_NEG_INF = 0xFF800000
F32_ONE = 0x3F800000
F32_SIGN = 0x80000000
F32_MAX = 0x7F7FFFFF
BF16_NAN = 0x7FC0

LOG2E = 0x3FB8AA3B
LN2 = 0x3F317218
TWO = 0x40000000

GUARD_BITS = 8
EXP2_FRAC_BITS = 26
LOG_FRAC_BITS = 30

# Checksum tolerance terms (2^-17 relative, 2^-116 absolute)
TOL_REL = 0x37000000
TOL_ABS = 0x05800000


# ----------------------------------------------------------------------------
# Tables and constants, evaluated from their defining formulas


def _round_half_up(value):
    return (value.numerator * 2 + value.denominator) // (2 * value.denominator)


def _decimal_round_half_up(value):
    # A value this close to a tie would need more digits; none of ours is.
    whole = int(value)
    fraction = value - whole
    assert abs(fraction - Decimal("0.5")) > Decimal("1e-40")
    return whole + (1 if fraction > Decimal("0.5") else 0)


def _make_tables():
    with localcontext() as context:
        context.prec = 80
        ln2 = Decimal(2).ln()
        exp2_tab = [_decimal_round_half_up((ln2 * i / 128).exp() * 2**26) for i in range(128)]
        log_tab = [_decimal_round_half_up((Decimal(128 + i) / 128).ln() / ln2 * 2**30) for i in range(128)]
        constants = [
            _decimal_round_half_up(ln2 * 2**26),
            _decimal_round_half_up(ln2 * ln2 / 2 * 2**26),
            _decimal_round_half_up(2**30 / ln2),
            _decimal_round_half_up(2**30 / (2 * ln2)),
            _decimal_round_half_up(2**30 / (3 * ln2)),
        ]
    recip_seed = [_round_half_up(Fraction(2**16) / (1 + Fraction(2 * i + 1, 256))) for i in range(128)]
    log_rc = [_round_half_up(Fraction(2**30) / (1 + Fraction(i, 128))) for i in range(128)]
    tables = [np.array(table, dtype=np.int64) for table in (exp2_tab, recip_seed, log_rc, log_tab)]
    return tables, constants


(EXP2_TAB, RECIP_SEED, LOG_RC, LOG_TAB), (C1, C2, K1, K2, K3) = _make_tables()


# ----------------------------------------------------------------------------
# Formats


def u32(bits):
    return np.asarray(bits, dtype=np.uint32)


def f32_value(bits):
    """Exact value of FP32 bit patterns as float64 (NaN payloads are not kept)."""
    with np.errstate(invalid="ignore"):
        return u32(bits).view(np.float32).astype(np.float64)


def f32_is_nan(bits):
    bits = u32(bits)
    return (bits & 0x7FFFFFFF) > F32_POS_INF


def f32_is_inf(bits):
    return (u32(bits) & 0x7FFFFFFF) == F32_POS_INF


def f32_abs(bits):
    return u32(bits) & np.uint32(0x7FFFFFFF)


def bf16_to_f32(bits):
    """BF16 operand as FP32: denormals read as zeros of their sign, NaN canonical."""
    bits = np.asarray(bits, dtype=np.uint32) & 0xFFFF
    exponent = (bits >> 7) & 0xFF
    out = np.where(exponent == 0, bits & 0x8000, bits) << 16
    nan = (exponent == 0xFF) & ((bits & 0x7F) != 0)
    return np.where(nan, np.uint32(F32_NAN), out).astype(np.uint32)


def bf16_value(bits):
    return f32_value(bf16_to_f32(bits))


def f32_to_bf16(bits):
    """Round FP32 to BF16, nearest even, overflow to infinity, NaN canonical."""
    bits = u32(bits).astype(np.uint64)
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) >> 16
    out = np.where(f32_is_nan(bits.astype(np.uint32)), BF16_NAN, rounded)
    return out.astype(np.uint16)


def _make_e4m3_table():
    table = np.zeros(256, dtype=np.uint16)
    for code in range(256):
        sign = code >> 7
        exponent = (code >> 3) & 0xF
        mantissa = code & 0x7
        if exponent == 0xF and mantissa == 0x7:
            table[code] = BF16_NAN
            continue
        if exponent == 0:
            value = Fraction(mantissa, 8) * Fraction(1, 2**6)
        else:
            value = (1 + Fraction(mantissa, 8)) * Fraction(2) ** (exponent - 7)
        if value == 0:
            table[code] = sign << 15
            continue
        # Every E4M3 value has at most 4 significant bits, so BF16 holds it.
        scale = 0
        while value < 1:
            value *= 2
            scale -= 1
        while value >= 2:
            value /= 2
            scale += 1
        fraction = value - 1
        assert (fraction * 128).denominator == 1
        table[code] = (sign << 15) | ((scale + 127) << 7) | int(fraction * 128)
    return table


E4M3_TO_BF16 = _make_e4m3_table()


def e4m3_to_bf16(bits):
    return E4M3_TO_BF16[np.asarray(bits, dtype=np.uint8)]


# ----------------------------------------------------------------------------
# R32 and the FP32 operations


def r32(value):
    """R32 of exact values held in float64: 24 bits nearest even, then flush or overflow."""
    value = np.asarray(value, dtype=np.float64)
    with np.errstate(over="ignore", under="ignore", invalid="ignore"):
        rounded = value.astype(np.float32).view(np.uint32)

    # The IEEE conversion rounds to 24 bits like R32 in the normal range and
    # on overflow. Below 2^-126 it rounds on the subnormal grid instead, so we
    # redo that range: only a value within half a 24-bit ulp of 2^-126 rounds
    # up to it, and everything else flushes to a signed zero.
    magnitude = np.abs(value)
    sign = np.signbit(value).astype(np.uint32) << np.uint32(31)
    tiny = magnitude < 2.0**-126
    lifted = np.where(magnitude >= 2.0**-126 - 2.0**-151, sign | np.uint32(0x00800000), sign)
    out = np.where(tiny, lifted, rounded)
    return np.where(np.isnan(value), np.uint32(F32_NAN), out).astype(np.uint32)


def fadd(a, b):
    # Rounding the float64 sum again to 24 bits is exact R32: 53 >= 2 * 24 + 2.
    with np.errstate(invalid="ignore", over="ignore"):
        return r32(f32_value(a) + f32_value(b))


def fsub(a, b):
    return fadd(a, u32(b) ^ np.uint32(F32_SIGN))


def fmul(a, b):
    # The float64 product of two FP32 values is exact.
    with np.errstate(invalid="ignore", over="ignore"):
        return r32(f32_value(a) * f32_value(b))


def fmax(values, axis=-1):
    """Maximum along an axis; NaN if any operand is NaN."""
    values = u32(values)
    nan = f32_is_nan(values).any(axis=axis)
    with np.errstate(invalid="ignore"):
        biggest = values.view(np.float32).max(axis=axis)
    return np.where(nan, np.uint32(F32_NAN), biggest.view(np.uint32)).astype(np.uint32)


def fle(a, b):
    return f32_value(a) <= f32_value(b)


def fadd_flushed(a, b):
    """(+) and, per element, whether a non-zero exact sum returned zero."""
    total = fadd(a, b)
    # The float64 sum of two FP32 values is zero only when the exact sum is.
    with np.errstate(invalid="ignore", over="ignore"):
        exact = f32_value(a) + f32_value(b)
    return total, (exact != 0) & (f32_abs(total) == 0)


def sum16(values, flushed=False):
    """Fixed sum16 tree over the last axis (16 elements).

    With flushed, also returns whether any add of the tree flushed a non-zero sum.
    """
    level = u32(values)
    assert level.shape[-1] == 16
    flush = np.zeros(level.shape[:-1], dtype=bool)
    while level.shape[-1] > 1:
        if flushed:
            level, lost = fadd_flushed(level[..., 0::2], level[..., 1::2])
            flush |= lost.any(axis=-1)
        else:
            level = fadd(level[..., 0::2], level[..., 1::2])
    return (level[..., 0], flush) if flushed else level[..., 0]


def chunk_sum(values, flushed=False):
    """sum16 of each 16-element chunk of the last axis, then the chunk sums in order."""
    values = u32(values)
    chunks = sum16(values.reshape(values.shape[:-1] + (-1, 16)), flushed)
    if flushed:
        chunks, flush = chunks
        flush = flush.any(axis=-1)
    total = chunks[..., 0]
    for index in range(1, chunks.shape[-1]):
        if flushed:
            total, lost = fadd_flushed(total, chunks[..., index])
            flush |= lost
        else:
            total = fadd(total, chunks[..., index])
    return (total, flush) if flushed else total


def p16(bits):
    """Round FP32 to 16 significant bits, nearest even; p is in [0, 1] or NaN."""
    bits = u32(bits).astype(np.uint64)
    rounded = (bits + 0x7F + ((bits >> 8) & 1)) & 0xFFFFFF00
    return np.where(f32_is_nan(bits.astype(np.uint32)), F32_NAN, rounded).astype(np.uint32)


# ----------------------------------------------------------------------------
# Dot4


def _bf16_exponent(bits):
    # Integer significand of 8 bits: value = (128 + f) * 2^(biased - 134)
    return ((np.asarray(bits, dtype=np.int32) >> 7) & 0xFF) - 134


def _p16_exponent(bits):
    # Integer significand of 16 bits: value = M * 2^(biased - 142)
    return ((np.asarray(bits, dtype=np.uint32) >> 23) & 0xFF).astype(np.int32) - 142


def _f32_exponent(bits):
    return ((np.asarray(bits, dtype=np.uint32) >> 23) & 0xFF).astype(np.int32) - 150


def _power_of_two(exponent):
    return ((np.asarray(exponent, dtype=np.int64) + 1023) << 52).view(np.float64)


def _lanes(array):
    return array[..., 0], array[..., 1], array[..., 2], array[..., 3]


def dot4(product, exponent):
    """dot4 over the last axis (4 products).

    product holds the exact product values (float64, zero, infinite or NaN)
    and exponent the e of each product written as M * 2^e with its W-bit
    integer significand.
    """
    assert product.shape[-1] == 4
    special = not np.isfinite(product).all()
    if special:
        with np.errstate(invalid="ignore"):
            nan = np.isnan(product).any(axis=-1)
            pos_inf = (product == np.inf).any(axis=-1)
            neg_inf = (product == -np.inf).any(axis=-1)
        nan |= pos_inf & neg_inf
        product = np.where(np.isfinite(product), product, 0.0)

    # Alignment to the largest exponent among the non-zero products
    lowest = np.int32(-(1 << 20))
    exponent = np.where(product != 0, exponent, lowest).astype(np.int32)
    e0, e1, e2, e3 = _lanes(exponent)
    e_max = np.maximum(np.maximum(e0, e1), np.maximum(e2, e3))
    e_max = np.where(e_max == lowest, GUARD_BITS, e_max) - GUARD_BITS
    unit = _power_of_two(e_max)
    inverse = _power_of_two(-e_max)[..., None]
    p0, p1, p2, p3 = _lanes(np.trunc(product * inverse))
    total = (p0 + p1) + (p2 + p3)

    out = r32(total * unit)
    out = np.where(total == 0, np.uint32(0), out)
    if special:
        out = np.where(pos_inf, np.uint32(F32_POS_INF), out)
        out = np.where(neg_inf, np.uint32(F32_NEG_INF), out)
        out = np.where(nan, np.uint32(F32_NAN), out)
    return out.astype(np.uint32)


def bf16_products(a, b):
    """Exact products and exponents of BF16 x BF16 (W = 16)."""
    with np.errstate(invalid="ignore"):
        product = bf16_value(a) * bf16_value(b)
    return product, _bf16_exponent(a) + _bf16_exponent(b)


def p16_products(p, v):
    """Exact products and exponents of P16 x BF16 (W = 24)."""
    with np.errstate(invalid="ignore"):
        product = f32_value(p) * bf16_value(v)
    return product, _p16_exponent(p) + _bf16_exponent(v)


def rounded_products(a, x):
    """Products of BF16 or FP32 a and FP32 x rounded with R32 (W = 24)."""
    a = u32(a)
    rounded = fmul(a, x)
    return f32_value(rounded), _f32_exponent(rounded)


# ----------------------------------------------------------------------------
# Score PE


def score_schedule(product, exponent):
    """Score PE schedule over the last axis (d products): dot4 groups into two partial sums."""
    depth = product.shape[-1]
    assert depth % 8 == 0
    groups = dot4(
        product.reshape(product.shape[:-1] + (depth // 4, 4)),
        exponent.reshape(exponent.shape[:-1] + (depth // 4, 4)),
    )
    acc = [np.zeros(groups.shape[:-1], dtype=np.uint32) for _ in range(2)]
    for t in range(depth // 4):
        acc[t % 2] = fadd(acc[t % 2], groups[..., t])
    return fadd(acc[0], acc[1])


def scores(q, k):
    """Score tile: q (rows, d) and k (keys, d) BF16, scores (rows, keys) FP32."""
    q = np.asarray(q, dtype=np.uint16)[:, None, :]
    k = np.asarray(k, dtype=np.uint16)[None, :, :]
    product, exponent = bf16_products(q, k)
    return score_schedule(product, exponent)


# ----------------------------------------------------------------------------
# Exp2


def exp2(y):
    """exp2 of FP32 bit patterns, table plus degree-2 polynomial."""
    y = u32(y)
    value = f32_value(y)
    sign = (y >> 31).astype(bool)
    biased = ((y >> 23) & 0xFF).astype(np.int64)
    significand = (y & 0x7FFFFF).astype(np.int64) | np.where(biased > 0, 1 << 23, 0)
    biased = np.maximum(biased, 1)

    # Fixed point with 26 fraction bits, magnitude truncated
    left = np.clip(biased - 124, 0, 10)
    right = np.clip(124 - biased, 0, 63)
    magnitude = (significand << left) >> right
    fixed = np.where(sign, -magnitude, magnitude)

    n = fixed >> EXP2_FRAC_BITS
    fraction = fixed & ((1 << EXP2_FRAC_BITS) - 1)
    index = fraction >> 19
    rest = fraction & ((1 << 19) - 1)

    t1 = (rest * C2) >> 26
    u = C1 + t1
    v = (rest * u) >> 26
    poly = (1 << 26) + v
    product = EXP2_TAB[index] * poly

    high = product >= (1 << 53)
    shift = np.where(high, 30, 29)
    exponent = n + high
    kept = product >> shift
    rest = product & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    kept = kept + ((rest > half) | ((rest == half) & ((kept & 1) == 1)))
    carry = kept == (1 << 24)
    kept = np.where(carry, kept >> 1, kept)
    exponent = exponent + carry

    out = (np.clip(exponent + 127, 0, 255) << 23) | (kept & ((1 << 23) - 1))
    out = np.where(exponent < -126, 0, out)
    out = np.where(exponent > 127, F32_POS_INF, out)

    with np.errstate(invalid="ignore"):
        out = np.where(value < -127, 0, out)
        out = np.where(value >= 128, F32_POS_INF, out)
    out = np.where(value == 0, F32_ONE, out)
    out = np.where(np.isnan(value), F32_NAN, out)
    return out.astype(np.uint32)


# ----------------------------------------------------------------------------
# Softmax


def scale_constant(scale):
    """c = scale (*) LOG2E."""
    return fmul(scale, LOG2E)


def softmax_x(s, c, masked, bias=None):
    """Steps 1 to 3: x from the scores, masked positions -inf, -0 made +0."""
    x = fmul(s, c)
    if bias is not None:
        x = fadd(x, fmul(bf16_to_f32(bias), LOG2E))
    x = np.where(masked, np.uint32(F32_NEG_INF), x)
    return np.where(x == F32_SIGN, np.uint32(0), x).astype(np.uint32)


def softmax_step(x, m_old, l_old):
    """Steps 4 to 8 for rows of 16 x values: returns m_new, l_new, alpha and P16."""
    x = u32(x)
    m_old = u32(m_old)
    m_new = fmax(np.concatenate([m_old[..., None], x], axis=-1))
    empty = (m_new == F32_NEG_INF)

    p = exp2(fsub(x, m_new[..., None]))
    p = np.where(empty[..., None], np.uint32(0), p)
    alpha = exp2(fsub(m_old, m_new))
    alpha = np.where(empty, np.uint32(0), alpha).astype(np.uint32)

    p = p16(p)
    l_new = fadd(fmul(alpha, l_old), sum16(p))
    return m_new, l_new, alpha, p


# ----------------------------------------------------------------------------
# Output PE


def output_pe(p, v, alpha, o_old, first):
    """New O for rows of one tile: p (rows, 16) P16, v (16, d) BF16, o_old (rows, d)."""
    p = u32(p)
    v = np.asarray(v, dtype=np.uint16)
    rows, depth = p.shape[0], v.shape[1]

    base = fmul(np.asarray(alpha, dtype=np.uint32)[:, None], o_old)
    base = np.where(np.asarray(first)[:, None], np.uint32(0), base)

    # products[row, g, k, c] = P16[row, 4g + k] * V[4g + k, c]
    p_groups = p.reshape(rows, 4, 4)[..., None]
    v_groups = v.reshape(4, 4, depth)[None]
    product, exponent = p16_products(p_groups, v_groups)
    terms = dot4(np.moveaxis(product, 2, -1), np.moveaxis(exponent, 2, -1))

    out = base
    for g in range(4):
        out = fadd(out, terms[:, g, :])
    return out


# ----------------------------------------------------------------------------
# Normalizer


def recip(l):
    """Newton reciprocal of positive FP32 l (l infinite gives +0)."""
    l = u32(l)
    biased = ((l >> 23) & 0xFF).astype(np.int64)
    fraction = l & np.uint32(0x7FFFFF)
    significand = fraction | np.uint32(F32_ONE)

    r = r32(RECIP_SEED[fraction >> 16] * 2.0**-16)
    for _ in range(2):
        t = fmul(significand, r)
        e = fsub(TWO, t)
        r = fmul(r, e)

    out = r32(np.ldexp(f32_value(r), (127 - biased).astype(np.int32)))
    return np.where(f32_is_inf(l), np.uint32(0), out).astype(np.uint32)


def log2_fixed(l):
    """LG, log2 l with 30 fraction bits, as int64."""
    l = u32(l)
    exponent = ((l >> 23) & 0xFF).astype(np.int64) - 127
    fraction = (l & np.uint32(0x7FFFFF)).astype(np.int64)
    index = fraction >> 16
    low = fraction & 0xFFFF

    dl = (low * LOG_RC[index]) >> 23
    a = K2 - ((dl * K3) >> 30)
    b = K1 - ((dl * a) >> 30)
    g = (dl * b) >> 30
    return exponent * (1 << 30) + LOG_TAB[index] + g


def lg(l):
    return r32(np.ldexp(log2_fixed(l).astype(np.float64), -LOG_FRAC_BITS))


def normalize(m, l, o):
    """Final output (rows, d) FP32 and log-sum-exp (rows,) of rows with state m, l, O."""
    m, l, o = u32(m), u32(l), u32(o)
    nan = f32_is_nan(m) | f32_is_nan(l)
    masked = ~nan & (l == 0)

    out = fmul(o, recip(l)[:, None])
    lse = fmul(fadd(m, lg(l)), LN2)

    out = np.where(masked[:, None], np.uint32(0), out)
    out = np.where(nan[:, None], np.uint32(F32_NAN), out)
    lse = np.where(masked, np.uint32(F32_NEG_INF), lse)
    lse = np.where(nan, np.uint32(F32_NAN), lse)
    return out.astype(np.uint32), lse.astype(np.uint32), masked


# ----------------------------------------------------------------------------
# Checksums


def bf16_abs(bits):
    return np.asarray(bits, dtype=np.uint16) & np.uint16(0x7FFF)


def bf16_non_finite(bits):
    return (np.asarray(bits, dtype=np.uint16) & 0x7F80) == 0x7F80


def tile_sums(k, v):
    """ksum, kabs (d,), vsum, vabs (16,) and the K and V flush flags of one K/V tile (16, d) BF16."""
    k = np.asarray(k, dtype=np.uint16)
    v = np.asarray(v, dtype=np.uint16)
    ksum, ksum_flush = sum16(bf16_to_f32(k).T, flushed=True)
    kabs, kabs_flush = sum16(bf16_to_f32(bf16_abs(k)).T, flushed=True)
    vsum, vsum_flush = chunk_sum(bf16_to_f32(v), flushed=True)
    vabs, vabs_flush = chunk_sum(bf16_to_f32(bf16_abs(v)), flushed=True)
    k_flush = ksum_flush.any() | kabs_flush.any()
    v_flush = vsum_flush.any() | vabs_flush.any()
    return ksum, kabs, vsum, vabs, k_flush, v_flush


def tile_checksums(k, v):
    """ksum, kabs (d,) and vsum, vabs (16,) of one K/V tile (16, d) BF16."""
    return tile_sums(k, v)[:4]


def tile_flush_flags(k, v):
    """Flush flags of the K and V tile: a tile-sum add flushed a non-zero sum."""
    return tile_sums(k, v)[4:]


def check_tolerance(bound):
    """(bound (*) 2^-17) (+) 2^-116, and where it is finite."""
    tolerance = fadd(fmul(bound, TOL_REL), TOL_ABS)
    return tolerance, ~f32_is_nan(tolerance) & ~f32_is_inf(tolerance)


def saturate(observed, finite_tolerance):
    """An infinite observed sum under a finite tolerance, as the largest finite value of its sign."""
    observed = u32(observed)
    largest = (observed & np.uint32(F32_SIGN)) | np.uint32(F32_MAX)
    return np.where(finite_tolerance & f32_is_inf(observed), largest, observed).astype(np.uint32)


def check_passes(observed, expected, bound, saturated=False):
    """|observed (-) expected| <= (bound (*) 2^-17) (+) 2^-116, and whether the tolerance is finite.

    saturated applies the slice checks' rule for an infinite observed sum;
    the drain check compares the sum as it is.
    """
    tolerance, finite_tolerance = check_tolerance(bound)
    if saturated:
        observed = saturate(observed, finite_tolerance)
    difference = f32_abs(fsub(observed, expected))
    return fle(difference, tolerance), finite_tolerance


def score_check(q, ksum, kabs, s):
    """Score checksum of rows q (rows, d) BF16 against their score rows s (rows, 16).

    Returns (pass, tolerance finite) per row. The K tile's flush flag is
    applied by the caller.
    """
    q = np.asarray(q, dtype=np.uint16)
    q32 = bf16_to_f32(q)
    product, exponent = rounded_products(q32, ksum[None, :])
    cs = score_schedule(product, exponent)
    product, exponent = rounded_products(bf16_to_f32(bf16_abs(q)), kabs[None, :])
    ca = score_schedule(product, exponent)
    ss = sum16(s)
    return check_passes(ss, cs, ca, saturated=True)


def output_check(p, vsum, vabs, alpha, c_old, a_old, first, o_new):
    """Output checksum of one slice.

    Returns (pass, tolerance finite, C, A) per row, where C and A are the
    observed sums that the slice commits, infinite ones included. The V
    tile's flush flag is applied by the caller.
    """
    p = u32(p)
    rows = p.shape[0]
    c_old = np.where(first, np.uint32(0), c_old)
    a_old = np.where(first, np.uint32(0), a_old)
    base_c = fmul(alpha, c_old)
    base_a = fmul(alpha, a_old)

    expected = []
    for base, column in ((base_c, vsum), (base_a, vabs)):
        product, exponent = rounded_products(p, column[None, :])
        terms = dot4(product.reshape(rows, 4, 4), exponent.reshape(rows, 4, 4))
        total = base
        for g in range(4):
            total = fadd(total, terms[:, g])
        expected.append(total)

    observed = chunk_sum(o_new)
    observed_abs = chunk_sum(f32_abs(o_new))
    passes, finite_tolerance = check_passes(observed, expected[0], expected[1], saturated=True)
    return passes, finite_tolerance, observed, observed_abs


def drain_check(o, c, a):
    """Drain check of final O rows (rows, d) against their row state C and A.

    The drain sums each row as the output array does and compares the sum
    with C within A's tolerance. Returns (pass, tolerance finite) per row; a
    row with a tolerance that is not finite is skipped.
    """
    return check_passes(chunk_sum(o), c, a)
