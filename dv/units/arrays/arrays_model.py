"""Bit-exact array arithmetic."""

import numpy as np

QNAN = 0x7FC00000
NEG_INF = 0xFF800000
MIN_NORMAL = 2.0**-126
OVERFLOW = 2.0**128


# Bit patterns and values


def as_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def to_f64(bits):
    """FP32 bits to float64, reading subnormals as zero of their sign."""
    bits = np.asarray(bits, dtype=np.uint32)
    exponent = (bits >> 23) & 0xFF
    flushed = np.where(exponent == 0, bits & 0x80000000, bits).astype(np.uint32)
    return flushed.view(np.float32).astype(np.float64)


def bf16_to_f64(bits):
    return to_f64(np.asarray(bits, dtype=np.uint32) << 16)


def pack(values, nan_mask=None):
    """float64 values already on the FP32 grid to bits, with flush and canonical NaN."""
    values = np.asarray(values, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        tiny = (np.abs(values) < MIN_NORMAL) & np.isfinite(values)
        values = np.where(tiny, np.copysign(0.0, values), values)
        bits = values.astype(np.float32).view(np.uint32)
    nan = np.isnan(values) if nan_mask is None else (nan_mask | np.isnan(values))
    return np.where(nan, np.uint32(QNAN), bits).astype(np.uint32)


def round_significand(values, bits_kept):
    """Round float64 values to bits_kept significant bits, nearest even, unbounded exponent."""
    values = np.asarray(values, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        mantissa, exponent = np.frexp(values)
        scaled = np.round(mantissa * 2.0**bits_kept)
        rounded = np.ldexp(scaled, exponent - bits_kept)
    finite = np.isfinite(values)
    rounded = np.where(finite, rounded, values)
    return np.where(np.abs(rounded) >= OVERFLOW, np.copysign(np.inf, values), rounded)


# Arithmetic operations


def fp32_add(a_bits, b_bits):
    a = to_f64(a_bits).astype(np.float32)
    b = to_f64(b_bits).astype(np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        total = (a + b).astype(np.float64)
    return pack(total)


def fp32_mul(a_bits, b_bits):
    a = to_f64(a_bits)
    b = to_f64(b_bits)
    with np.errstate(over="ignore", invalid="ignore"):
        product = a * b
    return pack(round_significand(product, 24))


def exact_mul(a, b):
    """Products that fit FP32 exactly (BF16 x BF16, P16 x BF16), apart from range."""
    with np.errstate(over="ignore", invalid="ignore"):
        product = a * b
    with np.errstate(invalid="ignore"):
        product = np.where(np.abs(product) >= OVERFLOW, np.copysign(np.inf, product), product)
    return pack(product)


def bf16_mul(a_bf16, b_bf16):
    return exact_mul(bf16_to_f64(a_bf16), bf16_to_f64(b_bf16))


def p16_mul(p_bits, v_bf16):
    return exact_mul(to_f64(p_bits), bf16_to_f64(v_bf16))


def fp32_max(a_bits, b_bits):
    """Larger operand, -0 below +0, NaN if either is NaN, subnormals read as zero."""
    a = to_f64(a_bits)
    b = to_f64(b_bits)
    nan = np.isnan(a) | np.isnan(b)
    with np.errstate(invalid="ignore"):
        pick_a = (a > b) | ((a == b) & ~(np.signbit(a) & ~np.signbit(b)))
    picked = np.where(pick_a, pack(a), pack(b))
    return np.where(nan, np.uint32(QNAN), picked).astype(np.uint32)


def p16_round(bits):
    values = to_f64(bits)
    rounded = round_significand(values, 16)
    return pack(rounded)


def add_tree(bits, axis=-1):
    """Balanced tree along axis: lanes 2i and 2i+1 meet first."""
    level = np.moveaxis(np.asarray(bits, dtype=np.uint32), axis, -1)
    while level.shape[-1] > 1:
        level = fp32_add(level[..., 0::2], level[..., 1::2])
    return level[..., 0]


from exp2_model import exp2  # noqa: E402


# Job reference


def bf16_bits(values):
    """Round float64 values to BF16 bit patterns (nearest even), for stimulus."""
    bits = as_bits(values).astype(np.uint64)
    rounding = 0x7FFF + ((bits >> 16) & 1)
    return ((bits + rounding) >> 16).astype(np.uint32)


class JobReference:
    """Scores, P rows and the running state of one job, tile by tile."""

    def __init__(self, q, rows, head_dim, group, qpos0, causal, window, score_c):
        self.q = np.asarray(q, dtype=np.uint32)
        self.rows = rows
        self.head_dim = head_dim
        self.group = group
        self.qpos0 = qpos0
        self.causal = causal
        self.window = window
        self.score_c = np.uint32(score_c)
        self.m = np.full(rows, NEG_INF, dtype=np.uint32)
        self.l = np.zeros(rows, dtype=np.uint32)
        self.contributed = np.zeros(rows, dtype=bool)
        self.o = np.zeros((rows, head_dim), dtype=np.uint32)
        self.o_defined = np.zeros(rows, dtype=bool)

    def masks(self, positions, out_of_range):
        query_token = np.arange(self.rows) // self.group
        limit = self.qpos0 + query_token
        pos = np.asarray(positions, dtype=np.int64)[None, :]
        masked = np.asarray(out_of_range, dtype=bool)[None, :] | np.zeros((self.rows, 1), dtype=bool)
        if self.causal:
            masked |= pos > limit[:, None]
        if self.window:
            masked |= pos + self.window <= limit[:, None]
        return masked

    def scores(self, k, positions, out_of_range):
        """sigma per row and token: slice sums accumulated from slice 0, scaled, masked."""
        slices = self.head_dim // 32
        acc = None
        for s in range(slices):
            q_slice = self.q[:, None, s * 32 : (s + 1) * 32]
            k_slice = np.asarray(k, dtype=np.uint32)[None, :, s * 32 : (s + 1) * 32]
            slice_sum = add_tree(bf16_mul(q_slice, k_slice))
            acc = slice_sum if acc is None else fp32_add(acc, slice_sum)
        sigma = fp32_mul(acc, np.full_like(acc, self.score_c))
        masked = self.masks(positions, out_of_range)
        return np.where(masked, np.uint32(NEG_INF), sigma).astype(np.uint32)

    def tile(self, k, v, positions, out_of_range):
        """Process one tile, returning (sigma, P rows, alpha, o_zero)."""
        sigma = self.scores(k, positions, out_of_range)
        masked = self.masks(positions, out_of_range)
        tile_max = sigma[:, 0]
        for token in range(1, 16):
            tile_max = fp32_max(tile_max, sigma[:, token])
        m_new = fp32_max(self.m, tile_max)
        live = m_new != NEG_INF
        first = live & ~self.contributed
        o_zero = ~self.contributed

        diff = fp32_add(self.m, m_new ^ np.uint32(0x80000000))
        alpha = np.where(self.contributed, exp2(diff), np.uint32(0)).astype(np.uint32)

        shifted = fp32_add(sigma, (m_new ^ np.uint32(0x80000000))[:, None])
        p = p16_round(exp2(shifted))
        p = np.where(masked, np.uint32(0), p).astype(np.uint32)

        row_sum = add_tree(p)
        scaled = fp32_mul(alpha, self.l)
        base = np.where(first, np.uint32(0), scaled).astype(np.uint32)
        new_l = fp32_add(base, row_sum)
        self.l = np.where(live, new_l, self.l).astype(np.uint32)
        self.m = np.where(live, m_new, self.m).astype(np.uint32)
        self.contributed = self.contributed | live

        # O = (o_zero ? +0 : alpha * O) + tree16(p * v), the product of a masked token +0
        v = np.asarray(v, dtype=np.uint32)
        products = p16_mul(p[:, :, None], v[None, :, :])
        products = np.where(masked[:, :, None], np.uint32(0), products).astype(np.uint32)
        tile_sum = add_tree(products, axis=1)
        old = fp32_mul(np.repeat(alpha[:, None], self.head_dim, axis=1), self.o)
        old = np.where(o_zero[:, None], np.uint32(0), old).astype(np.uint32)
        self.o = fp32_add(old, tile_sum)
        return sigma, p, alpha, o_zero


def fp64_attention(q, k, v, masked, score_c):
    """FP64 softmax attention over all tiles, with exp2 and the folded scale c."""
    qf = bf16_to_f64(q)
    kf = bf16_to_f64(k)
    vf = bf16_to_f64(v)
    scores = (qf @ kf.T) * to_f64(np.uint32(score_c))
    scores = np.where(masked, -np.inf, scores)
    peak = np.max(scores, axis=1, keepdims=True)
    live = np.isfinite(peak[:, 0])
    peak = np.where(np.isfinite(peak), peak, 0.0)
    weights = np.where(masked, 0.0, np.exp2(scores - peak))
    total = weights.sum(axis=1)
    out = weights @ vf
    return out, total, peak[:, 0], live
