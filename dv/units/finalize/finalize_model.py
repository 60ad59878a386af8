# Finalize arithmetic reference model

import math
from fractions import Fraction

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
LN2 = 0x3F317218
BF16_QNAN = 0x7FC0


def unpack(x):
    return x >> 31, (x >> 23) & 0xFF, x & 0x7FFFFF


def classify(x):
    """Kind and signed exact value of an FP32 operand, with subnormals read as zero."""
    sign, exponent, fraction = unpack(x)
    if exponent == 0xFF:
        return ("nan" if fraction else "inf"), sign, None
    if exponent == 0:
        return "zero", sign, Fraction(0)
    value = Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)
    return "normal", sign, -value if sign else value


def round_nearest_even(value):
    """Integer nearest to a non-negative Fraction, ties to even."""
    whole, rest = divmod(value.numerator, value.denominator)
    twice = 2 * rest
    if twice > value.denominator or (twice == value.denominator and whole & 1):
        whole += 1
    return whole


def pack(sign, magnitude):
    """Round a positive exact magnitude to 24 bits with an unbounded exponent, then flush or
    overflow as FP32."""
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    elif Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    significand = round_nearest_even(magnitude * Fraction(2) ** (23 - exponent))
    if significand == 1 << 24:
        significand >>= 1
        exponent += 1
    if exponent < -126:
        return sign << 31
    if exponent > 127:
        return (sign << 31) | POS_INF
    return (sign << 31) | ((exponent + 127) << 23) | (significand - (1 << 23))


def from_exact(value):
    if value == 0:
        return 0
    return pack(1 if value < 0 else 0, abs(value))


def add(a, b):
    kind_a, sign_a, value_a = classify(a)
    kind_b, sign_b, value_b = classify(b)
    if "nan" in (kind_a, kind_b):
        return QNAN
    if kind_a == "inf" and kind_b == "inf":
        return QNAN if sign_a != sign_b else a
    if kind_a == "inf":
        return a
    if kind_b == "inf":
        return b
    if kind_a == "zero" and kind_b == "zero":
        return (sign_a & sign_b) << 31
    return from_exact(value_a + value_b)


def mul(a, b):
    kind_a, sign_a, value_a = classify(a)
    kind_b, sign_b, value_b = classify(b)
    sign = sign_a ^ sign_b
    if "nan" in (kind_a, kind_b):
        return QNAN
    if "inf" in (kind_a, kind_b):
        if "zero" in (kind_a, kind_b):
            return QNAN
        return (sign << 31) | POS_INF
    if "zero" in (kind_a, kind_b):
        return sign << 31
    return pack(sign, abs(value_a * value_b))


def bf16_rne(x):
    sign, exponent, fraction = unpack(x)
    if exponent == 0xFF:
        return BF16_QNAN if fraction else (sign << 15) | 0x7F80
    if exponent == 0:
        return sign << 15
    field = x & 0x7FFFFFFF
    upper, lower = field >> 16, field & 0xFFFF
    if lower > 0x8000 or (lower == 0x8000 and upper & 1):
        upper += 1
    return (sign << 15) | upper


def recip(x):
    sign, exponent, fraction = unpack(x)
    if exponent == 0xFF:
        return QNAN if fraction else sign << 31
    if exponent == 0:
        return (sign << 31) | POS_INF
    if fraction == 0:
        biased = 254 - exponent
        return sign << 31 if biased <= 0 else (sign << 31) | (biased << 23)
    significand = (1 << 23) + fraction
    index = fraction >> 16
    seed = (1 << 17) // (129 + index)
    error0 = ((1 << 33) - 1 - significand * seed) >> 13
    estimate1 = seed * (1 << 6) + ((seed * error0) >> 14)
    error1 = ((1 << 39) - 1 - significand * estimate1) >> 9
    estimate2 = estimate1 * (1 << 12) + ((estimate1 * error1) >> 18)
    rounded = round_nearest_even(Fraction(estimate2, 16))
    biased = 253 - exponent
    if biased <= 0:
        return sign << 31
    return (sign << 31) | (biased << 23) | (rounded - (1 << 23))


def log2_tables():
    step = 1 / 128
    offset, slope, curve = [], [], []
    for index in range(128):
        y0, y1, y2 = (math.log2(1 + index * step + k * step / 2) for k in range(3))
        offset.append(round(y0 * 2**30))
        slope.append(round((4 * y1 - 3 * y0 - y2) / step * 2**21))
        curve.append(round(2 * (2 * y1 - y0 - y2) / step**2 * 2**13))
    return offset, slope, curve


LOG2_OFFSET, LOG2_SLOPE, LOG2_CURVE = log2_tables()


def log2(x):
    sign, exponent, fraction = unpack(x)
    if exponent == 0:
        return NEG_INF
    if exponent == 0xFF and fraction:
        return QNAN
    if sign:
        return QNAN
    if exponent == 0xFF:
        return POS_INF
    if exponent < 127:
        return QNAN
    whole = exponent - 127
    index = fraction >> 16
    rest = fraction & 0xFFFF
    slope = LOG2_SLOPE[index] - ((LOG2_CURVE[index] * (rest >> 4)) >> 11)
    poly = (slope * rest) >> 14
    fixed = whole * (1 << 30) + LOG2_OFFSET[index] + poly
    if fixed == 0:
        return 0
    return pack(0, Fraction(fixed, 1 << 30))


def finalize_row(m, l, o_values, v_scale):
    """Output BF16 codes, LSE and the masked flag of one row."""
    if m == NEG_INF:
        return [0] * len(o_values), NEG_INF, True
    scale = mul(v_scale, recip(l))
    outputs = [bf16_rne(mul(value, scale)) for value in o_values]
    lse = mul(add(m, log2(l)), LN2)
    return outputs, lse, False
