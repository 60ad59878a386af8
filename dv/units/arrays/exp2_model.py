"""exp2 in integer steps."""

import math

import numpy as np

QNAN = 0x7FC00000
POS_INF = 0x7F800000


def _table(scale, extra):
    return np.array([round(2.0 ** (j / 128) * extra * 2.0**scale) for j in range(128)], dtype=np.int64)


BASE = _table(26, 1.0)
SLOPE = _table(22, math.log(2))
CURVE = _table(14, math.log(2) ** 2 / 2)


def _round_half_even_div8(y):
    quotient = y >> 3
    remainder = y & 7
    up = (remainder > 4) | ((remainder == 4) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def exp2(bits):
    """FP32 bits in, FP32 bits out."""
    bits = np.asarray(bits, dtype=np.uint32)
    shape = bits.shape
    bits = bits.reshape(-1).astype(np.int64)
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    is_nan = (exponent == 0xFF) & (fraction != 0)
    is_inf = (exponent == 0xFF) & (fraction == 0)
    # Finite |x| >= 128 has exponent field 134 or more
    big = (exponent >= 134) & ~is_nan & ~is_inf

    significand = np.where(exponent == 0, 0, (1 << 23) + fraction)
    shift = np.clip(exponent, 0, 133) - 127
    magnitude = np.where(shift >= 0, significand << np.maximum(shift, 0), significand >> np.minimum(np.maximum(-shift, 0), 63))
    fixed = np.where(sign == 1, -magnitude, magnitude)

    n = fixed >> 23
    frac = fixed - (n << 23)
    j = frac >> 16
    r = frac & 0xFFFF
    s = SLOPE[j] + ((CURVE[j] * (r >> 5)) >> 10)
    q = (r * s) >> 19
    y = BASE[j] + q
    g = _round_half_even_div8(y)
    b = n + 127
    normal = (b << 23) | (g - (1 << 23))
    result = np.where(b <= 0, 0, normal)

    result = np.where(big & (sign == 0), POS_INF, result)
    result = np.where(big & (sign == 1), 0, result)
    result = np.where(is_inf, np.where(sign == 0, POS_INF, 0), result)
    result = np.where(is_nan, QNAN, result)
    return result.astype(np.uint32).reshape(shape)


def self_check():
    """Integers give exact powers and the error stays within the stated bound."""
    values = np.arange(-126, 128, dtype=np.float32)
    got = exp2(values.view(np.uint32)).view(np.float32).astype(np.float64)
    assert np.array_equal(got, np.exp2(values.astype(np.float64))), "integer inputs are not exact"
    grid = -np.arange(1 << 16, dtype=np.float64) / 2.0**10
    got = exp2(grid.astype(np.float32).view(np.uint32)).view(np.float32).astype(np.float64)
    exact = np.exp2(grid.astype(np.float32).astype(np.float64))
    normal = exact >= 2.0**-126
    error = np.max(np.abs(got[normal] - exact[normal]) / exact[normal])
    assert error <= 2.0**-20, f"exp2 relative error {error} above 2^-20"
    return error
