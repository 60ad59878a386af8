"""Datapath arithmetic."""

import numpy as np

from .formats import round_to_e4m3

MIN_NORMAL = 2.0**-126
ROUND_UP_TO_MIN = 2.0**-126 * (1 - 2.0**-25)
F32_NAN_BITS = 0x7FC00000
BF16_NAN_BITS = 0x7FC0
LN2_BITS = 0x3F317218
ONE_BITS = 0x3F800000
TABLE_SIZE = 128


def _array(values):
    return np.asarray(values, dtype=np.float64)


# FP32 values travel as float64 arrays that hold exact FP32 numbers


def from_bits(bits):
    """FP32 encodings to values; subnormal encodings become zeros of their sign."""
    with np.errstate(invalid="ignore"):
        values = np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)
    return flush(values)


def to_bits(values):
    """Values to FP32 encodings, every NaN as 0x7FC00000."""
    values = _array(values)
    bits = values.astype(np.float32).view(np.uint32)
    return np.where(np.isnan(values), np.uint32(F32_NAN_BITS), bits).astype(np.uint32)


def bf16_values(bits):
    """BF16 encodings to values, subnormals read as zeros."""
    return from_bits(np.asarray(bits, dtype=np.uint32) << 16)


def _tiny(magnitude):
    """Nonzero magnitudes below 2^-126."""
    return (magnitude < MIN_NORMAL) & (magnitude > 0)


def flush(values):
    values = _array(values)
    tiny = _tiny(np.abs(values))
    if not tiny.any():
        return values
    return np.where(tiny, np.copysign(0.0, values), values)


def _limit(values):
    """Flush and overflow of a result that is already rounded to 24 bits."""
    values = flush(values)
    with np.errstate(over="ignore"):
        return values.astype(np.float32).astype(np.float64)


def round24(values):
    """Nearest-even rounding to 24 significant bits with an unbounded exponent, then flush and overflow.

    values must be exact, or float64 results of one operation on FP32 numbers.
    """
    values = _array(values)
    with np.errstate(over="ignore", invalid="ignore"):
        rounded = values.astype(np.float32).astype(np.float64)
    magnitude = np.abs(values)
    tiny = _tiny(magnitude)
    if not tiny.any():
        return rounded

    # Below 2^-126 only the values within half a unit of 2^-126 round up to it
    kept = np.where(magnitude >= ROUND_UP_TO_MIN, np.copysign(MIN_NORMAL, values), np.copysign(0.0, values))
    return np.where(tiny, kept, rounded)


# Operations


def add(a, b):
    # A float64 sum of two FP32 numbers rounds to FP32 exactly as a single rounding would
    with np.errstate(invalid="ignore"):
        return round24(flush(a) + flush(b))


def sub(a, b):
    return add(a, -_array(b))


def mul(a, b):
    # FP32 products are exact in float64
    with np.errstate(invalid="ignore"):
        return round24(flush(a) * flush(b))


def exact_mul(a, b):
    """Product that needs no rounding (BF16 by BF16, P16 by BF16), with flush and overflow."""
    with np.errstate(invalid="ignore"):
        return _limit(flush(a) * flush(b))


def maximum(a, b):
    a = flush(a)
    b = flush(b)
    larger = np.where(a > b, a, np.where(b > a, b, np.where(np.signbit(a), b, a)))
    return np.where(np.isnan(a) | np.isnan(b), np.nan, larger)


def bf16_mul(a_bits, b_bits):
    return exact_mul(bf16_values(a_bits), bf16_values(b_bits))


def p16_mul(p, v_bits):
    """P16 weight (as an FP32 value) times a BF16 value; the low 8 fraction bits of p are ignored."""
    p = _array(p)
    p_bits = to_bits(p) & np.uint32(0xFFFFFF00)
    truncated = np.where(np.isnan(p), np.nan, from_bits(p_bits))
    return exact_mul(truncated, bf16_values(v_bits))


def tree(values, axis=-1):
    """Balanced adder tree over one axis, lanes 2i and 2i+1 paired at every level."""
    values = flush(np.moveaxis(_array(values), axis, -1))
    if values.shape[-1] & (values.shape[-1] - 1):
        raise ValueError("tree width is not a power of two")

    # Skip the operand flush inside the tree, because every partial sum is already a result
    while values.shape[-1] > 1:
        with np.errstate(invalid="ignore"):
            values = round24(values[..., 0::2] + values[..., 1::2])
    return values[..., 0]


def _round_bits(bits, drop):
    """Nearest-even rounding of FP32 encodings, dropping the low drop fraction bits."""
    bits = np.asarray(bits, dtype=np.uint64)
    half = np.uint64((1 << (drop - 1)) - 1)
    odd = (bits >> np.uint64(drop)) & np.uint64(1)
    return ((bits + half + odd) >> np.uint64(drop)).astype(np.uint64)


def bf16_rne(values):
    """FP32 values to BF16 encodings."""
    values = flush(values)
    bits = to_bits(values)
    rounded = _round_bits(bits, 16).astype(np.uint16)
    return np.where(np.isnan(values), np.uint16(BF16_NAN_BITS), rounded).astype(np.uint16)


def p16(values):
    """FP32 values rounded to 16 significant bits, returned as values."""
    values = flush(values)
    bits = (_round_bits(to_bits(values), 8) << np.uint64(8)).astype(np.uint32)
    return np.where(np.isnan(values), np.nan, from_bits(bits))


# Fixed-point tables


def _nearest(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)


def exp2_tables():
    step = np.arange(TABLE_SIZE) / TABLE_SIZE
    growth = np.exp2(step)
    base = _nearest(growth * 2.0**26)
    slope = _nearest(growth * np.log(2.0) * 2.0**22)
    curve = _nearest(growth * np.log(2.0) ** 2 / 2 * 2.0**14)
    return base, slope, curve


def log2_tables():
    width = 1.0 / TABLE_SIZE
    start = 1.0 + np.arange(TABLE_SIZE) * width
    y0 = np.log2(start)
    y1 = np.log2(start + width / 2)
    y2 = np.log2(start + width)
    offset = _nearest(y0 * 2.0**30)
    slope = _nearest((4 * y1 - 3 * y0 - y2) / width * 2.0**21)
    curve = _nearest(2 * (2 * y1 - y0 - y2) / width**2 * 2.0**13)
    return offset, slope, curve


def recip_seeds():
    return np.array([(1 << 17) // (129 + index) for index in range(TABLE_SIZE)], dtype=np.int64)


EXP2_BASE, EXP2_SLOPE, EXP2_CURVE = exp2_tables()
LOG2_OFFSET, LOG2_SLOPE, LOG2_CURVE = log2_tables()
RECIP_SEED = recip_seeds()


def _fields(values):
    bits = to_bits(flush(values)).astype(np.int64)
    return bits >> 31, (bits >> 23) & 0xFF, bits & 0x7FFFFF


def _round_half_even(value, shift):
    """value / 2^shift rounded to nearest, ties to even, for non-negative integers."""
    quotient = value >> shift
    remainder = value & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & (quotient & 1 == 1))
    return quotient + up


def _pack(sign, exponent, fraction):
    bits = (sign << 31) | (np.clip(exponent, 0, 255) << 23) | fraction
    return bits.astype(np.uint32)


def exp2(values):
    """exp2 of FP32 values."""
    values = flush(values)
    sign, exponent, fraction = _fields(values)

    # Fixed-point argument with 23 fraction bits, truncated
    significand = np.where(exponent == 0, 0, (1 << 23) + fraction)
    shift = exponent - 127
    magnitude = np.where(shift >= 0, significand << np.clip(shift, 0, 8), significand >> np.clip(-shift, 0, 63))
    fixed = np.where(sign == 1, -magnitude, magnitude)

    # Split and evaluate
    whole = fixed >> 23
    part = fixed - (whole << 23)
    index = part >> 16
    rest = part & 0xFFFF
    slope = EXP2_SLOPE[index] + ((EXP2_CURVE[index] * (rest >> 5)) >> 10)
    mantissa = EXP2_BASE[index] + ((rest * slope) >> 19)

    # Round and pack
    rounded = _round_half_even(mantissa, 3)
    carry = rounded == 1 << 24
    rounded = np.where(carry, 1 << 23, rounded)
    biased = whole + carry + 127
    bits = _pack(np.zeros_like(biased), biased, (rounded - (1 << 23)) & 0x7FFFFF)
    result = from_bits(bits)
    result = np.where(biased <= 0, 0.0, result)
    result = np.where(biased >= 255, np.inf, result)

    # Inputs outside the steps
    result = np.where(values >= 128, np.inf, result)
    result = np.where(values <= -128, 0.0, result)
    return np.where(np.isnan(values), np.nan, result)


def log2(values):
    """log2 of FP32 values, defined for l >= 1."""
    values = flush(values)
    _, exponent, fraction = _fields(values)
    index = fraction >> 16
    rest = fraction & 0xFFFF
    slope = LOG2_SLOPE[index] - ((LOG2_CURVE[index] * (rest >> 4)) >> 11)
    fixed = ((exponent - 127) << 30) + LOG2_OFFSET[index] + ((slope * rest) >> 14)

    # The fixed-point value has at most 37 bits, so float64 holds it exactly
    result = round24(np.ldexp(fixed.astype(np.float64), -30))
    result = np.where(fixed == 0, 0.0, result)
    result = np.where(values < 1.0, np.nan, result)
    result = np.where(values == 0.0, -np.inf, result)
    result = np.where(values == np.inf, np.inf, result)
    result = np.where(np.signbit(values) & (values != 0.0), np.nan, result)
    return np.where(np.isnan(values), np.nan, result)


def recip(values):
    """Reciprocal of FP32 values by a table seed and two Newton-Raphson steps."""
    values = flush(values)
    sign, exponent, fraction = _fields(values)
    significand = (1 << 23) + fraction
    seed = RECIP_SEED[fraction >> 16]

    # First and second step
    error0 = ((1 << 33) - 1 - significand * seed) >> 13
    first = (seed << 6) + ((seed * error0) >> 14)
    error1 = ((1 << 39) - 1 - significand * first) >> 9
    second = (first << 12) + ((first * error1) >> 18)

    # Round and pack
    rounded = _round_half_even(second, 4)
    carry = rounded == 1 << 24
    rounded = np.where(carry, 1 << 23, rounded)
    biased = 253 - exponent + carry
    result = from_bits(_pack(sign, biased, (rounded - (1 << 23)) & 0x7FFFFF))
    result = np.where(biased <= 0, np.copysign(0.0, values), result)

    # Powers of two and specials
    power = from_bits(_pack(sign, 254 - exponent, np.zeros_like(fraction)))
    power = np.where(254 - exponent <= 0, np.copysign(0.0, values), power)
    result = np.where(fraction == 0, power, result)
    result = np.where(values == 0.0, np.copysign(np.inf, values), result)
    result = np.where(np.isinf(values), np.copysign(0.0, values), result)
    return np.where(np.isnan(values), np.nan, result)


# FP8 E4M3


def e4m3_to_bf16(codes):
    """Exact BF16 encodings of E4M3 codes; both NaN codes give 0x7FC0."""
    codes = np.asarray(codes, dtype=np.int64)
    sign = (codes >> 7) & 1
    exponent = (codes >> 3) & 0xF
    mantissa = codes & 0x7
    value = np.where(exponent == 0, mantissa / 8.0 * 2.0**-6, (1 + mantissa / 8.0) * np.exp2(exponent - 7.0))
    value = np.where(sign == 1, -value, value)
    bits = (value.astype(np.float32).view(np.uint32) >> 16).astype(np.uint16)
    return np.where((codes & 0x7F) == 0x7F, np.uint16(BF16_NAN_BITS), bits).astype(np.uint16)


def e4m3_quant(bf16_bits, scale_bits):
    """BF16 values times an FP32 inverse scale, rounded to E4M3 codes."""
    product = mul(bf16_values(bf16_bits), from_bits(np.uint32(scale_bits)))
    return round_to_e4m3(product.astype(np.float32))
