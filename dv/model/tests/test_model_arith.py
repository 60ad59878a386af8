"""Arithmetic self-tests against binary64."""

import numpy as np

from sk_model import arith

EXP2_BOUND = 2.0**-20
LOG2_BOUND = 2.0**-22
LOG2_EXTRA = 2.0**-25
RECIP_BOUND = 2.0**-22


def bits(values):
    return arith.to_bits(np.asarray(values, dtype=np.float64))


def values(words):
    return arith.from_bits(np.asarray(words, dtype=np.uint32))


def ulp(values):
    return np.ldexp(1.0, np.frexp(np.abs(values))[1] - 24)


def test_fp32_rules():
    print("FP32 flush, rounding, zero signs and NaN")
    tiny = values(0x00400000)
    assert arith.add(tiny, 1.0) == 1.0
    assert np.signbit(arith.add(-0.0, values(0x80000001)))
    assert bits(arith.add(1.5, -1.5)) == 0x00000000
    assert bits(arith.add(-0.0, -0.0)) == 0x80000000
    assert bits(arith.add(np.inf, -np.inf)) == arith.F32_NAN_BITS
    assert bits(arith.mul(0.0, np.inf)) == arith.F32_NAN_BITS
    assert bits(arith.mul(-2.0, 0.0)) == 0x80000000

    # Ties to even on 24 bits
    assert bits(arith.add(1.0, 2.0**-24)) == 0x3F800000
    assert bits(arith.add(1.0 + 2.0**-23, 2.0**-24)) == 0x3F800002

    # Underflow judged after rounding
    assert bits(arith.mul(values(0x3F000001), values(0x00FFFFFE))) == 0x00800000
    assert bits(arith.mul(values(0x3F7FFFFF), values(0x00800000))) == 0x00000000
    assert bits(arith.mul(values(0x3F7FFFFF), values(0x80800000))) == 0x80000000
    assert bits(arith.mul(2.0**127, 2.0)) == 0x7F800000

    # max orders -0 below +0 and returns NaN for any NaN
    assert bits(arith.maximum(-0.0, 0.0)) == 0 and bits(arith.maximum(0.0, -0.0)) == 0
    assert bits(arith.maximum(np.nan, 1.0)) == arith.F32_NAN_BITS
    assert bits(arith.maximum(-np.inf, -3.0)) == bits(-3.0)


def test_roundings():
    print("BF16 and P16 rounding")
    assert arith.bf16_rne(values(0x3F808000)) == 0x3F80
    assert arith.bf16_rne(values(0x3F818000)) == 0x3F82
    assert arith.bf16_rne(values(0x3F808001)) == 0x3F81
    assert arith.bf16_rne(values(0x7F7FFFFF)) == 0x7F80
    assert arith.bf16_rne(np.nan) == 0x7FC0
    assert arith.bf16_rne(values(0x80400000)) == 0x8000
    assert bits(arith.p16(values(0x3F800080))) == 0x3F800000
    assert bits(arith.p16(values(0x3F800180))) == 0x3F800200
    assert bits(arith.p16(values(0x3F8000C0))) == 0x3F800100
    assert bits(arith.p16(np.nan)) == arith.F32_NAN_BITS
    assert bits(arith.p16_mul(values(0x3F8000FF), 0x3F80)) == 0x3F800000


def test_tree_order():
    print("adder tree pairs neighbours")
    lanes = np.array([1.0, 2.0**-24, 2.0**-24, 1.0])
    assert arith.tree(lanes) == 2.0
    lanes = np.array([1.0, 2.0**-24, 2.0**-24, 2.0**-24])
    # (1 + 2^-24) rounds to 1, (2^-24 + 2^-24) = 2^-23, 1 + 2^-23 is exact
    assert arith.tree(lanes) == 1.0 + 2.0**-23


def test_exp2_bound():
    grid = -np.arange(1, 1 << 23, 3, dtype=np.float64) / 2.0**23
    rng = np.random.default_rng(11)
    random = -rng.uniform(0, 126, 1 << 20).astype(np.float32).astype(np.float64)
    fine = -rng.uniform(0, 1, 1 << 20).astype(np.float32).astype(np.float64)
    for name, x in (("grid of [-1, 0)", grid), ("random in (-126, 0]", random), ("random in (-1, 0]", fine)):
        got = arith.exp2(x)
        error = np.abs(got - np.exp2(x)) / np.exp2(x)
        print(f"exp2 {name}: {x.size} points, worst relative error 2^{np.log2(error.max()):.2f}")
        assert error.max() <= EXP2_BOUND

    print("exp2 of integers and specials")
    integers = np.arange(-126, 128, dtype=np.float64)
    assert (arith.exp2(integers) == np.exp2(integers)).all()
    assert arith.exp2(0.0) == 1.0 and arith.exp2(-0.0) == 1.0
    assert arith.exp2(values(0x00000001)) == 1.0
    assert arith.exp2(-np.inf) == 0.0 and not np.signbit(arith.exp2(-np.inf))
    assert arith.exp2(np.inf) == np.inf and arith.exp2(128.0) == np.inf
    assert arith.exp2(-128.0) == 0.0 and arith.exp2(-126.5) == 0.0
    assert bits(arith.exp2(np.nan)) == arith.F32_NAN_BITS


def test_log2_bound():
    significands = 1.0 + np.arange(0, 1 << 23, 2, dtype=np.float64) / 2.0**23
    rng = np.random.default_rng(12)
    small = rng.uniform(1, 16, 1 << 20).astype(np.float32).astype(np.float64)
    large = np.exp2(rng.uniform(4, 127, 1 << 20)).astype(np.float32).astype(np.float64)
    for name, x in (("every second significand of [1, 2)", significands), ("random in [1, 16)", small)):
        error = np.abs(arith.log2(x) - np.log2(x))
        print(f"log2 {name}: {x.size} points, worst absolute error 2^{np.log2(error.max()):.2f}")
        assert error.max() <= LOG2_BOUND
    got = arith.log2(large)
    excess = np.abs(got - np.log2(large)) - ulp(got) / 2
    print(f"log2 random in [16, 2^127): worst error beyond half an ulp 2^{np.log2(max(excess.max(), 2.0**-60)):.2f}")
    assert excess.max() <= LOG2_EXTRA

    print("log2 specials")
    assert bits(arith.log2(1.0)) == 0
    assert arith.log2(0.0) == -np.inf and arith.log2(-0.0) == -np.inf and arith.log2(values(0x80000001)) == -np.inf
    assert bits(arith.log2(0.5)) == arith.F32_NAN_BITS and bits(arith.log2(-2.0)) == arith.F32_NAN_BITS
    assert bits(arith.log2(-np.inf)) == arith.F32_NAN_BITS and arith.log2(np.inf) == np.inf


def test_recip_bound():
    significands = 1.0 + np.arange(1, 1 << 23, 2, dtype=np.float64) / 2.0**23
    rng = np.random.default_rng(13)
    random = np.exp2(rng.uniform(-125, 125, 1 << 20)).astype(np.float32).astype(np.float64)
    random *= rng.choice([-1.0, 1.0], random.size)
    for name, x in (("odd significands of [1, 2)", significands), ("random exponents", random)):
        error = np.abs(arith.recip(x) * x - 1.0)
        print(f"recip {name}: {x.size} points, worst relative error 2^{np.log2(error.max()):.2f}")
        assert error.max() <= RECIP_BOUND

    print("recip of powers of two and specials")
    powers = np.exp2(np.arange(-125, 127, dtype=np.float64))
    assert (arith.recip(powers) == 1.0 / powers).all()
    assert arith.recip(2.0**127) == 0.0
    assert arith.recip(-0.0) == -np.inf and arith.recip(values(0x00000010)) == np.inf
    assert bits(arith.recip(-np.inf)) == 0x80000000
    assert bits(arith.recip(np.nan)) == arith.F32_NAN_BITS
