"""BF16, FP32 and FP8 E4M3 bit conversions."""

import ml_dtypes
import numpy as np

E4M3 = np.dtype(ml_dtypes.float8_e4m3fn)
E4M3_MAX = 448.0
E4M3_NAN_BITS = 0x7F
E4M3_MIN_NORMAL_EXPONENT = -6
E4M3_MANTISSA_BITS = 3


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def bits_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bits_f64(bits):
    return bits_f32(bits).astype(np.float64)


def bf16_f32_bits(bits):
    """Exact widening of BF16 bit patterns to FP32 bit patterns."""
    return np.asarray(bits, dtype=np.uint32) << 16


def bf16_f64(bits):
    return bits_f64(bf16_f32_bits(bits))


def round_to_e4m3(values):
    """E4M3 codes of FP32 values, nearest-even, saturating at 448, NaN stored as 0x7F."""
    values = np.asarray(values, dtype=np.float32).astype(np.float64)
    magnitude = np.abs(values)
    finite = np.isfinite(values)
    safe = np.where(finite & (magnitude > 0), magnitude, 1.0)

    # Step between neighbours at the value's binade, fixed below the normal range
    exponent = np.maximum(np.frexp(safe)[1] - 1, E4M3_MIN_NORMAL_EXPONENT)
    quantum = np.ldexp(1.0, exponent - E4M3_MANTISSA_BITS)
    rounded = np.rint(magnitude / np.where(finite, quantum, 1.0)) * quantum
    rounded = np.where(finite, np.minimum(rounded, E4M3_MAX), E4M3_MAX)

    codes = np.copysign(rounded, values).astype(np.float32).astype(E4M3).view(np.uint8)
    return np.where(np.isnan(values), E4M3_NAN_BITS, codes).astype(np.uint8)
