# Arithmetic reference model

import math

import ml_dtypes
import numpy as np

FP32_QNAN = 0x7FC00000
FP32_INF = 0x7F800000
FP32_SIGN = 0x80000000
FP32_ONE = 0x3F800000
BF16_QNAN = 0x7FC0
E4M3_NAN = 0x7F
E4M3_MAX = 448.0
LN2_FP32 = 0x3F317218


def _u32(bits):
    return np.asarray(bits, dtype=np.int64).astype(np.uint32)


def as_float(bits):
    """FP32 encodings to binary64 values."""
    return _u32(bits).view(np.float32).astype(np.float64)


def is_nan(bits):
    bits = _u32(bits)
    return ((bits & FP32_INF) == FP32_INF) & ((bits & 0x7FFFFF) != 0)


def flush_input(bits):
    """Read subnormal inputs as zero of the same sign."""
    bits = _u32(bits)
    return np.where((bits & FP32_INF) == 0, bits & FP32_SIGN, bits).astype(np.uint32)


def round_to_fp32(values):
    """Round binary64 values to FP32 as the block does.

    Rounding is to nearest even with an unbounded exponent, a rounded magnitude
    below 2^-126 becomes a zero of the same sign, and 2^128 or more becomes infinity.
    """
    values = np.asarray(values, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        small = np.abs(values) < 2.0**-126
        # Scaling into the normal range rounds to 24 bits without gradual underflow
        rescaled = (values * 2.0**64).astype(np.float32).astype(np.float64) * 2.0**-64
        rounded = np.where(small, rescaled, values).astype(np.float32)
    bits = rounded.view(np.uint32)
    bits = np.where((bits & FP32_INF) == 0, bits & FP32_SIGN, bits)
    return np.where(np.isnan(values), FP32_QNAN, bits).astype(np.uint32)


def fp32_add(a, b):
    # A binary64 sum rounded again to 24 bits equals the direct rounding (53 >= 2*24+2)
    total = as_float(flush_input(a)) + as_float(flush_input(b))
    return round_to_fp32(total)


def fp32_mul(a, b):
    # Products of 24-bit significands are exact in binary64
    with np.errstate(invalid="ignore"):
        product = as_float(flush_input(a)) * as_float(flush_input(b))
    return round_to_fp32(product)


def fp32_max(a, b):
    a = flush_input(a)
    b = flush_input(b)
    value_a = as_float(a)
    value_b = as_float(b)
    both_zero = (value_a == 0) & (value_b == 0)
    zero_result = np.where(((a >> 31) == 0) | ((b >> 31) == 0), 0, FP32_SIGN)
    result = np.where(value_b > value_a, b, a)
    result = np.where(both_zero, zero_result, result)
    return np.where(is_nan(a) | is_nan(b), FP32_QNAN, result).astype(np.uint32)


def bf16_to_fp32(bits16):
    return (_u32(bits16) << 16).astype(np.uint32)


def bf16_mul(a16, b16):
    return fp32_mul(bf16_to_fp32(a16), bf16_to_fp32(b16))


def p16_mul(p32, b16):
    p32 = _u32(p32)
    short = np.where(is_nan(p32), p32, p32 & 0xFFFFFF00).astype(np.uint32)
    return fp32_mul(short, bf16_to_fp32(b16))


def bf16_round(a):
    a = flush_input(a)
    rounded = a.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.uint32)
    return np.where(is_nan(a), BF16_QNAN, rounded).astype(np.uint32)


def p16_round(a):
    a = flush_input(a)
    value = as_float(a)
    # Round to 16 significant bits with an integer significand of the binade
    exponent = np.floor(np.log2(np.where((value != 0) & np.isfinite(value), np.abs(value), 1.0)))
    quantum = np.exp2(exponent - 15)
    with np.errstate(invalid="ignore"):
        rounded = np.round(value / quantum) * quantum
    rounded = np.where(np.isfinite(value), rounded, value)
    return round_to_fp32(rounded)


def fp8_to_bf16(codes):
    codes = np.asarray(codes, dtype=np.int64).astype(np.uint8)
    values = codes.view(ml_dtypes.float8_e4m3fn).astype(np.float32)
    bits = (values.view(np.uint32) >> 16).astype(np.uint32)
    return np.where(np.isnan(values), BF16_QNAN, bits).astype(np.uint32)


def fp8_quant(v16, k32):
    scaled = fp32_mul(bf16_to_fp32(v16), k32)
    value = scaled.view(np.float32)
    clamped = np.clip(value, -E4M3_MAX, E4M3_MAX)
    codes = clamped.astype(ml_dtypes.float8_e4m3fn).view(np.uint8).astype(np.uint32)
    return np.where(is_nan(scaled), E4M3_NAN, codes).astype(np.uint32)


def add_tree(lanes):
    """Balanced tree in lane order, lanes along the last axis."""
    level = [_u32(lane) for lane in np.moveaxis(np.asarray(lanes, dtype=np.int64), -1, 0)]
    while len(level) > 1:
        level = [fp32_add(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    return level[0]


# Constant tables, built from their formulas


def _round_nearest(value):
    return int(math.floor(value + 0.5))


def exp2_tables():
    base = [2.0 ** (index / 128) for index in range(128)]
    return (
        np.array([_round_nearest(b * 2.0**26) for b in base], dtype=np.int64),
        np.array([_round_nearest(b * math.log(2) * 2.0**22) for b in base], dtype=np.int64),
        np.array([_round_nearest(b * math.log(2) ** 2 / 2 * 2.0**14) for b in base], dtype=np.int64),
    )


def log2_tables():
    offsets, slopes, curves = [], [], []
    step = 2.0**-7
    for index in range(128):
        x0 = 1 + index * step
        y0, y1, y2 = math.log2(x0), math.log2(x0 + step / 2), math.log2(x0 + step)
        offsets.append(_round_nearest(y0 * 2.0**30))
        slopes.append(_round_nearest((4 * y1 - 3 * y0 - y2) / step * 2.0**21))
        curves.append(_round_nearest(2 * (2 * y1 - y0 - y2) / step**2 * 2.0**13))
    return tuple(np.array(table, dtype=np.int64) for table in (offsets, slopes, curves))


def recip_table():
    return np.array([2**17 // (129 + index) for index in range(128)], dtype=np.int64)


EXP2_BASE, EXP2_SLOPE, EXP2_CURVE = exp2_tables()
LOG2_OFFSET, LOG2_SLOPE, LOG2_CURVE = log2_tables()
RECIP_SEED = recip_table()


def _fields(bits):
    bits = np.asarray(bits, dtype=np.int64) & 0xFFFFFFFF
    return bits >> 31, (bits >> 23) & 0xFF, bits & 0x7FFFFF


def _round_even(value, drop):
    kept = value >> drop
    rest = value & ((1 << drop) - 1)
    half = 1 << (drop - 1)
    return kept + ((rest > half) | ((rest == half) & ((kept & 1) == 1)))


def exp2_fixed(fixed):
    """Fixed-point part of exp2: returns (integer part, 27-bit mantissa in units of 2^-26)."""
    fixed = np.asarray(fixed, dtype=np.int64)
    integer = fixed >> 23
    fraction = fixed & 0x7FFFFF
    index = fraction >> 16
    remainder = fraction & 0xFFFF
    curve_term = (EXP2_CURVE[index] * (remainder >> 5)) >> 10
    slope = EXP2_SLOPE[index] + curve_term
    poly = (remainder * slope) >> 19
    return integer, EXP2_BASE[index] + poly


def exp2(bits):
    sign, exponent, fraction = _fields(bits)
    significand = np.where(exponent == 0, 0, fraction | (1 << 23))
    shift = np.clip(133 - exponent, 0, 40)
    magnitude = (significand << 6) >> shift
    fixed = np.where(sign == 1, -magnitude, magnitude)
    integer, mantissa = exp2_fixed(fixed)
    rounded = _round_even(mantissa, 3)
    biased = integer + 127
    result = np.where(biased <= 0, 0, (np.clip(biased, 0, 255) << 23) | (rounded & 0x7FFFFF))
    out_of_range = (exponent >= 134) | ((exponent == 255) & (fraction == 0))
    result = np.where(out_of_range, np.where(sign == 1, 0, FP32_INF), result)
    result = np.where((exponent == 255) & (fraction != 0), FP32_QNAN, result)
    return result.astype(np.uint32)


def log2_fixed(fraction):
    """log2 of 1 + fraction * 2^-23 in units of 2^-30."""
    fraction = np.asarray(fraction, dtype=np.int64)
    index = fraction >> 16
    remainder = fraction & 0xFFFF
    curve_term = (LOG2_CURVE[index] * (remainder >> 4)) >> 11
    slope = LOG2_SLOPE[index] - curve_term
    poly = (slope * remainder) >> 14
    return LOG2_OFFSET[index] + poly


def log2(bits):
    sign, exponent, fraction = _fields(bits)
    fixed = ((exponent - 127) << 30) + log2_fixed(fraction)
    fixed = np.where((exponent >= 127) & (exponent < 255), fixed, 0)
    # Position of the leading one, exact because fixed < 2^53
    top = np.frexp(fixed.astype(np.float64))[1].astype(np.int64) - 1
    # Keep 24 significant bits, round to nearest even
    drop = np.maximum(top - 23, 0)
    widened = fixed << np.maximum(23 - top, 0)
    kept = widened >> drop
    twice_rest = (widened - (kept << drop)) << 1
    limit = np.int64(1) << drop
    rounded = kept + ((twice_rest > limit) | ((twice_rest == limit) & ((kept & 1) == 1)))
    carry = rounded >> 24
    biased = 127 + top - 30 + carry
    result = np.where(fixed == 0, 0, (biased << 23) | (rounded & 0x7FFFFF))
    result = np.where(exponent < 127, FP32_QNAN, result)
    result = np.where(exponent == 0, FP32_INF | FP32_SIGN, result)
    result = np.where((exponent == 255) & (fraction == 0), FP32_INF, result)
    result = np.where((sign == 1) & (exponent != 0), FP32_QNAN, result)
    result = np.where((exponent == 255) & (fraction != 0), FP32_QNAN, result)
    return result.astype(np.uint32)


def recip_fixed(fraction):
    """Newton estimate of 2^28 / (1 + fraction * 2^-23), with both error terms."""
    fraction = np.asarray(fraction, dtype=np.int64)
    significand = fraction | (1 << 23)
    seed = RECIP_SEED[fraction >> 16]
    error0 = ((1 << 33) - 1 - significand * seed) >> 13
    estimate1 = (seed << 6) + ((seed * error0) >> 14)
    error1 = ((1 << 39) - 1 - significand * estimate1) >> 9
    estimate2 = (estimate1 << 12) + ((estimate1 * error1) >> 18)
    return estimate2, error0, error1


def recip(bits):
    sign, exponent, fraction = _fields(bits)
    estimate, _, _ = recip_fixed(fraction)
    rounded = _round_even(estimate, 4)
    biased = 253 - exponent
    general = np.where(biased <= 0, 0, (np.clip(biased, 0, 255) << 23) | (rounded & 0x7FFFFF))
    power_biased = 254 - exponent
    power = np.where(power_biased <= 0, 0, np.clip(power_biased, 0, 255) << 23)
    result = np.where(fraction == 0, power, general)
    result = np.where(exponent == 0, FP32_INF, result)
    result = np.where(exponent == 255, 0, result)
    result = result | (sign << 31)
    result = np.where((exponent == 255) & (fraction != 0), FP32_QNAN, result)
    return result.astype(np.uint32)
