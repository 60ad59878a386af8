"""Checks of the FP64 attention reference."""

import math

import numpy as np
from ref_fp64 import TARGET_ROW_ERROR, accuracy, attention, bf16_to_f64, e4m3_to_f64, round_bf16, row_errors

from sk_tb.host import to_bf16_bits, to_e4m3_bits


def naive(q, k, v, scale, start, end, qpos0, group, causal, window):
    """Row by row, token by token, with the mask rules written out."""
    rows, dim = q.shape
    out = np.zeros((rows, dim))
    lse = np.full(rows, -math.inf)
    masked = np.zeros(rows, dtype=bool)
    for row in range(rows):
        query_pos = qpos0 + row // group
        kept = [pos for pos in range(k.shape[0]) if start <= pos < end and not (causal and pos > query_pos) and not (window and pos + window <= query_pos)]
        if not kept:
            masked[row] = True
            continue
        scores = [scale * math.fsum(q[row, d] * k[pos, d] for d in range(dim)) for pos in kept]
        top = max(scores)
        weights = [math.exp(score - top) for score in scores]
        total = math.fsum(weights)
        for d in range(dim):
            out[row, d] = math.fsum(weight * v[pos, d] for weight, pos in zip(weights, kept)) / total
        lse[row] = top + math.log(total)
    return out, lse, masked


def test_matches_naive_loops():
    rng = np.random.default_rng(1)
    cases = [
        dict(start=0, end=40, qpos0=39, group=4, causal=False, window=0),
        dict(start=5, end=40, qpos0=20, group=2, causal=True, window=0),
        dict(start=0, end=40, qpos0=30, group=1, causal=True, window=8),
        dict(start=33, end=40, qpos0=30, group=2, causal=True, window=0),
        dict(start=12, end=12, qpos0=12, group=1, causal=False, window=0),
    ]
    for case in cases:
        q = rng.standard_normal((8, 16))
        k = rng.standard_normal((40, 16))
        v = rng.standard_normal((40, 16))
        result = attention(q, k, v, 0.25, **case)
        out, lse, masked = naive(q, k, v, 0.25, **case)
        print(f"{case}: masked rows {np.flatnonzero(masked).tolist()}")
        assert np.array_equal(result.masked, masked)
        assert np.allclose(result.out, out, rtol=1e-12, atol=1e-14)
        assert np.allclose(result.lse[~masked], lse[~masked], rtol=1e-12)
        assert np.all(np.isneginf(result.lse[masked])) and not result.out[masked].any()


def test_masked_tokens_never_matter():
    rng = np.random.default_rng(2)
    q = rng.standard_normal((4, 8))
    k = rng.standard_normal((20, 8))
    v = rng.standard_normal((20, 8))
    clean = attention(q, k, v, 0.5, 4, 12, 10, group=1, causal=True)
    k[12:] = np.nan
    v[12:] = np.inf
    k[:4] = np.inf
    v[:4] = np.nan
    v[11] = np.nan
    dirty = attention(q, k, v, 0.5, 4, 12, 10, group=1, causal=True)
    assert np.allclose(clean.out[:1], dirty.out[:1], rtol=1e-13, atol=0)
    assert np.array_equal(clean.lse[:1], dirty.lse[:1])
    assert np.isnan(dirty.out[1:]).all()
    assert clean.masked_bits == 0


def test_lse_is_natural_log_of_the_sum():
    q = np.array([[1.0, 0.0]])
    k = np.array([[2.0, 0.0], [0.0, 1.0]])
    v = np.eye(2)
    result = attention(q, k, v, 1.0, 0, 2, 1)
    assert math.isclose(result.lse[0], math.log(math.exp(2.0) + 1.0), rel_tol=1e-15)
    assert np.allclose(result.out[0], [math.exp(2) / (math.exp(2) + 1), 1 / (math.exp(2) + 1)])


def test_formats_and_rounding():
    values = np.array([1.0, -2.5, 3.0e38, 1.0 + 2.0**-8, 1.0 + 3 * 2.0**-8])
    assert np.array_equal(bf16_to_f64(to_bf16_bits(values))[[0, 1, 3, 4]], [1.0, -2.5, 1.0, 1.0 + 2.0**-6])
    assert np.array_equal(round_bf16(values[[0, 3]]), [1.0, 1.0])
    bits = to_e4m3_bits(np.array([1.0, 500.0, -1000.0, np.nan, 0.0625]))
    assert bits.tolist() == [0x38, 0x7E, 0xFE, 0x7F, 0x18]
    assert np.array_equal(e4m3_to_f64(bits[[0, 1, 4]], 2.0), [2.0, 896.0, 0.125])


def test_bf16_rounding_alone_misses_the_row_target():
    rng = np.random.default_rng(3)
    q = bf16_to_f64(to_bf16_bits(rng.standard_normal((512, 128))))
    k = bf16_to_f64(to_bf16_bits(rng.standard_normal((256, 128))))
    v = bf16_to_f64(to_bf16_bits(rng.standard_normal((256, 128))))
    ref = attention(q, k, v, 1 / math.sqrt(128), 0, 256, 255)
    report = accuracy(round_bf16(ref.out), ref.lse, ref)
    for line in report.lines():
        print(line)
    assert report.worst_engine_error == 0.0
    assert report.share_over_target < 0.05
    assert np.max(row_errors(round_bf16(ref.out), ref.out)) < 2 * TARGET_ROW_ERROR
