"""Exact scalar restatement of R32, the FP32 operations, dot4 and exp2, for the tests."""

from fractions import Fraction

NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000


def f32_decode(bits):
    """('nan',), ('inf', sign) or ('num', Fraction, sign) of FP32 bits."""
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return ("nan",) if fraction else ("inf", sign)
    if exponent == 0:
        value = Fraction(fraction, 1 << 149)
    else:
        value = Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)
    return ("num", -value if sign else value, sign)


def bf16_decode(bits):
    """As f32_decode, with BF16 denormals read as zeros of their sign."""
    if (bits >> 7) & 0xFF == 0:
        bits &= 0x8000
    return f32_decode(bits << 16)


def r32(value, sign_of_zero=0):
    """R32 of an exact Fraction; sign_of_zero gives the sign of an exact zero."""
    if value == 0:
        return sign_of_zero << 31
    sign = 1 if value < 0 else 0
    numerator, denominator = abs(value.numerator), value.denominator
    # exponent = floor(log2 |value|)
    exponent = numerator.bit_length() - denominator.bit_length()
    if (numerator << max(0, -exponent)) < (denominator << max(0, exponent)):
        exponent -= 1
    # 24-bit significand with quotient and remainder, nearest even
    shift = 23 - exponent
    top = numerator << max(0, shift)
    bottom = denominator << max(0, -shift)
    kept, rest = divmod(top, bottom)
    if 2 * rest > bottom or (2 * rest == bottom and kept % 2):
        kept += 1
    if kept == 1 << 24:
        kept >>= 1
        exponent += 1
    if exponent >= 128:
        return (sign << 31) | POS_INF
    if exponent < -126:
        return sign << 31
    return (sign << 31) | ((exponent + 127) << 23) | (kept - (1 << 23))


def fadd(a, b):
    x, y = f32_decode(a), f32_decode(b)
    if x[0] == "nan" or y[0] == "nan":
        return NAN
    if x[0] == "inf" and y[0] == "inf":
        return NAN if x[1] != y[1] else a
    if x[0] == "inf":
        return a
    if y[0] == "inf":
        return b
    total = x[1] + y[1]
    if total == 0:
        # Only two negative zeros add to -0.
        return 0x80000000 if (x[1] == 0 and y[1] == 0 and x[2] and y[2]) else 0
    return r32(total)


def fmul(a, b):
    x, y = f32_decode(a), f32_decode(b)
    if x[0] == "nan" or y[0] == "nan":
        return NAN
    sign = (a ^ b) >> 31
    if x[0] == "inf" or y[0] == "inf":
        other = y if x[0] == "inf" else x
        if other[0] == "num" and other[1] == 0:
            return NAN
        return (sign << 31) | POS_INF
    return r32(x[1] * y[1], sign)


def _product(kind, a, b):
    """(class, sign, M, e) of one dot4 product as the rule text writes it."""
    x = bf16_decode(a)
    y = f32_decode(b) if kind != "bf16" else bf16_decode(b)
    if kind == "f32":
        rounded = fmul(bf16_to_f32(a), b)
        if rounded == NAN:
            return ("nan",)
        if rounded & 0x7FFFFFFF == POS_INF:
            return ("inf", rounded >> 31)
        if rounded & 0x7FFFFFFF == 0:
            return ("zero",)
        return ("num", rounded >> 31, (rounded & 0x7FFFFF) | (1 << 23), ((rounded >> 23) & 0xFF) - 150)
    if x[0] == "nan" or y[0] == "nan":
        return ("nan",)
    if x[0] == "inf" or y[0] == "inf":
        other = y if x[0] == "inf" else x
        if other[0] == "num" and other[1] == 0:
            return ("nan",)
        return ("inf", (x[-1] ^ y[-1]))
    if x[1] == 0 or y[1] == 0:
        return ("zero",)
    a_exp = ((a >> 7) & 0xFF) - 134
    a_sig = (a & 0x7F) | 0x80
    if kind == "bf16":
        b_exp = ((b >> 7) & 0xFF) - 134
        b_sig = (b & 0x7F) | 0x80
    else:
        # P16: 16 significant bits
        b_exp = ((b >> 23) & 0xFF) - 142
        b_sig = ((b & 0x7FFFFF) | (1 << 23)) >> 8
    return ("num", x[2] ^ y[2], a_sig * b_sig, a_exp + b_exp)


def bf16_to_f32(bits):
    if (bits >> 7) & 0xFF == 0:
        return (bits & 0x8000) << 16
    if (bits >> 7) & 0xFF == 0xFF and bits & 0x7F:
        return NAN
    return bits << 16


def dot4(kind, a, b, guard=8):
    """dot4 of four BF16 a with four b; kind 'bf16', 'p16' or 'f32' names b's format."""
    products = [_product(kind, x, y) for x, y in zip(a, b)]
    if any(p[0] == "nan" for p in products):
        return NAN
    signs = {p[1] for p in products if p[0] == "inf"}
    if len(signs) == 2:
        return NAN
    if signs:
        return (signs.pop() << 31) | POS_INF
    numbers = [p for p in products if p[0] == "num"]
    if not numbers:
        return 0
    e_max = max(p[3] for p in numbers)
    total = 0
    for _, sign, significand, exponent in numbers:
        contribution = (significand << guard) >> (e_max - exponent)
        total += -contribution if sign else contribution
    if total == 0:
        return 0
    return r32(Fraction(total) * Fraction(2) ** (e_max - guard))


EXP2_C1 = 46516320
EXP2_C2 = 16121328


def exp2(y, table):
    """exp2 of FP32 bits y, with EXP2_TAB given as a list."""
    kind = f32_decode(y)
    if kind[0] == "nan":
        return NAN
    if kind[0] == "inf":
        return POS_INF if kind[1] == 0 else 0
    value = kind[1]
    if value == 0:
        return 0x3F800000
    if value < -127:
        return 0
    if value >= 128:
        return POS_INF
    scaled = abs(value) * (1 << 26)
    fixed = scaled.numerator // scaled.denominator
    if value < 0:
        fixed = -fixed
    n = fixed >> 26
    f = fixed - (n << 26)
    i, r = f >> 19, f & ((1 << 19) - 1)
    t1 = (r * EXP2_C2) >> 26
    v = (r * (EXP2_C1 + t1)) >> 26
    product = table[i] * ((1 << 26) + v)
    if product >= 1 << 53:
        shift, exponent = 30, n + 1
    else:
        shift, exponent = 29, n
    kept, rest = product >> shift, product & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and kept & 1):
        kept += 1
    if kept == 1 << 24:
        kept >>= 1
        exponent += 1
    if exponent < -126:
        return 0
    if exponent > 127:
        return POS_INF
    return ((exponent + 127) << 23) | (kept - (1 << 23))
