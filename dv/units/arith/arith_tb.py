# Arithmetic cell stimulus and checks

from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import arith_model as model

# Latencies as the specification states them
LATENCY = {
    "add": 2,
    "mul": 2,
    "max": 1,
    "bf16_mul": 1,
    "p16_mul": 1,
    "bf16_round": 1,
    "p16_round": 1,
    "exp2": 6,
    "log2": 6,
    "recip": 8,
    "quant": 2,
    "tree2": 2,
    "tree16": 8,
    "tree32": 10,
}

PREFIXES = list(LATENCY)

FP32_SPECIALS = [
    0x00000000,
    0x80000000,
    0x00000001,
    0x807FFFFF,
    0x00400000,
    0x00800000,
    0x80800000,
    0x00800001,
    0x7F7FFFFF,
    0xFF7FFFFF,
    0x7F000000,
    0x3F800000,
    0xBF800000,
    0x3F800001,
    0x3FFFFFFF,
    0x7F800000,
    0xFF800000,
    0x7FC00000,
    0xFFC00000,
    0x7F800001,
    0x7FBFFFFF,
]

BF16_SPECIALS = [
    0x0000,
    0x8000,
    0x0001,
    0x807F,
    0x0080,
    0x8080,
    0x7F7F,
    0xFF7F,
    0x3F80,
    0xBF80,
    0x7F80,
    0xFF80,
    0x7FC0,
    0xFF81,
    0x7F81,
]


def log(dut, message):
    dut._log.info(message)


# Operand generators


def random_fp32(rng, count, low=1, high=254):
    """Normal numbers with exponents in [low, high] and random sign and fraction."""
    sign = rng.integers(0, 2, count, dtype=np.int64) << 31
    exponent = rng.integers(low, high + 1, count, dtype=np.int64) << 23
    fraction = rng.integers(0, 1 << 23, count, dtype=np.int64)
    return (sign | exponent | fraction).astype(np.uint32)


def raw_bits(rng, count, bits=32):
    return rng.integers(0, 1 << bits, count, dtype=np.int64).astype(np.uint32)


def short_significands(rng, count, kept_bits, low=100, high=154):
    """Normals whose fraction has only its top kept_bits set, so products land on ties."""
    values = random_fp32(rng, count, low, high)
    mask = ((1 << kept_bits) - 1) << (23 - kept_bits)
    return (values & (0xFF800000 | mask)).astype(np.uint32)


def with_specials(rng, values, specials, share=0.1):
    values = values.copy()
    picks = rng.random(len(values)) < share
    values[picks] = rng.choice(np.array(specials, dtype=np.uint32), int(picks.sum()))
    return values


def to_float_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def negate(bits):
    return (np.asarray(bits, dtype=np.uint32) ^ np.uint32(model.FP32_SIGN)).astype(np.uint32)


def add_operands(rng, count):
    part = count // 6
    a = random_fp32(rng, count, 90, 160)
    b = random_fp32(rng, count, 90, 160)

    # Exponent differences from 0 to 30
    start = part
    difference = rng.integers(0, 31, part, dtype=np.int64)
    a_exp = (a[start : start + part] >> 23) & 0xFF
    b_exp = np.clip(a_exp.astype(np.int64) - difference, 1, 254)
    b[start : start + part] = (b[start : start + part] & 0x807FFFFF) | (b_exp << 23).astype(np.uint32)

    # Near cancellation
    start += part
    ulps = rng.integers(-64, 65, part, dtype=np.int64)
    b[start : start + part] = negate((a[start : start + part].astype(np.int64) + ulps).astype(np.uint32))

    # Half-ulp ties: the smaller operand is a power of two at the guard position
    start += part
    a_exp = ((a[start : start + part] >> 23) & 0xFF).astype(np.int64)
    offset = rng.integers(24, 26, part, dtype=np.int64)
    signs = rng.integers(0, 2, part, dtype=np.int64) << 31
    b[start : start + part] = (signs | (np.clip(a_exp - offset, 1, 254) << 23)).astype(np.uint32)

    # Overflow and results near the bottom of the normal range
    start += part
    a[start : start + part // 2] = random_fp32(rng, part // 2, 250, 254)
    b[start : start + part // 2] = random_fp32(rng, part // 2, 250, 254)
    a[start + part // 2 : start + part] = random_fp32(rng, part - part // 2, 1, 3)
    b[start + part // 2 : start + part] = random_fp32(rng, part - part // 2, 1, 3)

    # Raw bit patterns and specials everywhere
    start += part
    a[start:] = raw_bits(rng, count - start)
    b[start:] = raw_bits(rng, count - start)
    return with_specials(rng, a, FP32_SPECIALS, 0.05), with_specials(rng, b, FP32_SPECIALS, 0.05)


def special_pairs(specials):
    a = np.array([x for x in specials for _ in specials], dtype=np.uint32)
    b = np.array([y for _ in specials for y in specials], dtype=np.uint32)
    return a, b


def mul_operands(rng, count):
    part = count // 4
    a = random_fp32(rng, count, 64, 190)
    b = random_fp32(rng, count, 64, 190)

    # Products that meet the top or the bottom of the exponent range
    a[:part] = random_fp32(rng, part, 100, 160)
    b_exp = np.clip(254 + 127 - ((a[:part] >> 23) & 0xFF).astype(np.int64) + rng.integers(-2, 3, part), 1, 254)
    b[:part] = ((b[:part] & 0x807FFFFF) | (b_exp << 23).astype(np.uint32)).astype(np.uint32)
    a[part : 2 * part] = random_fp32(rng, part, 30, 100)
    b_exp = np.clip(127 - ((a[part : 2 * part] >> 23) & 0xFF).astype(np.int64) + rng.integers(-1, 3, part), 1, 254)
    b[part : 2 * part] = ((b[part : 2 * part] & 0x807FFFFF) | (b_exp << 23).astype(np.uint32)).astype(np.uint32)

    # Short significands give exact ties
    a[2 * part : 3 * part] = short_significands(rng, part, 12)
    b[2 * part : 3 * part] = short_significands(rng, part, 13)

    a[3 * part :] = raw_bits(rng, count - 3 * part)
    b[3 * part :] = raw_bits(rng, count - 3 * part)
    return with_specials(rng, a, FP32_SPECIALS, 0.05), with_specials(rng, b, FP32_SPECIALS, 0.05)


def bf16_values(rng, count, low=1, high=254):
    return (random_fp32(rng, count, low, high) >> 16).astype(np.uint32)


# Harness


async def start(dut):
    Clock(dut.clk, 10, unit="ns").start()
    for prefix in PREFIXES:
        getattr(dut, f"{prefix}_in_valid").value = 0
    dut.fp8_in_code.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream(dut, prefix, operands, output="out_result", idle_share=0.1, seed=1):
    """Drive one vector per cycle with random idle cycles and collect results in order.

    Every result must appear exactly LATENCY cycles after its vector, and no
    out_valid may appear without one.
    """
    rng = np.random.default_rng(seed)
    latency = LATENCY[prefix]
    in_valid = getattr(dut, f"{prefix}_in_valid")
    out_valid = getattr(dut, f"{prefix}_out_valid")
    out_data = getattr(dut, f"{prefix}_{output}")
    handles = {name: getattr(dut, f"{prefix}_{name}") for name in operands}
    count = len(next(iter(operands.values())))
    results = [None] * count
    pending = deque()
    cycle = 0
    issued = 0
    while issued < count or pending:
        await FallingEdge(dut.clk)
        cycle += 1
        if int(out_valid.value):
            assert pending, f"{prefix}: out_valid without a vector at cycle {cycle}"
            due, index = pending.popleft()
            assert due == cycle, f"{prefix}: result {index} came at cycle {cycle}, expected {due}"
            results[index] = int(out_data.value)
        else:
            assert not pending or pending[0][0] != cycle, f"{prefix}: result {pending[0][1]} missing at cycle {cycle}"
        if issued < count and rng.random() >= idle_share:
            for name, values in operands.items():
                handles[name].value = int(values[issued])
            in_valid.value = 1
            pending.append((cycle + latency, issued))
            issued += 1
        else:
            in_valid.value = 0
        if issued and issued % 5000 == 0 and in_valid.value:
            log(dut, f"{prefix}: {issued} of {count} vectors driven")
    in_valid.value = 0
    return np.array(results, dtype=np.uint64).astype(np.uint32)


def compare(dut, name, operands, got, expected, width=32):
    expected = np.asarray(expected, dtype=np.uint32)
    wrong = np.nonzero(got != expected)[0]
    digits = width // 4
    for index in wrong[:10]:
        inputs = ", ".join(f"{key}={int(values[index]):0{max(digits, 4)}x}" for key, values in operands.items())
        dut._log.error(f"{name}: {inputs} gave {int(got[index]):0{digits}x}, expected {int(expected[index]):0{digits}x}")
    log(dut, f"{name}: {len(got) - len(wrong)} of {len(got)} results match")
    assert len(wrong) == 0, f"{name}: {len(wrong)} mismatches"


async def run_cell(dut, prefix, operands, reference, width=32, output="out_result"):
    await start(dut)
    log(dut, f"{prefix}: {len(next(iter(operands.values())))} vectors, latency {LATENCY[prefix]}")
    got = await stream(dut, prefix, operands, output)
    compare(dut, prefix, operands, got, reference(*operands.values()), width)


# Cells


@cocotb.test()
async def fp32_add_cell(dut):
    rng = np.random.default_rng(11)
    a, b = add_operands(rng, 12000)
    pairs = special_pairs(FP32_SPECIALS)
    a = np.concatenate([pairs[0], a])
    b = np.concatenate([pairs[1], b])
    await run_cell(dut, "add", {"in_a": a, "in_b": b}, model.fp32_add)


@cocotb.test()
async def fp32_mul_cell(dut):
    rng = np.random.default_rng(12)
    a, b = mul_operands(rng, 12000)
    pairs = special_pairs(FP32_SPECIALS)
    a = np.concatenate([pairs[0], a])
    b = np.concatenate([pairs[1], b])
    await run_cell(dut, "mul", {"in_a": a, "in_b": b}, model.fp32_mul)


@cocotb.test()
async def fp32_max_cell(dut):
    rng = np.random.default_rng(13)
    count = 6000
    a = random_fp32(rng, count, 100, 140)
    b = random_fp32(rng, count, 100, 140)
    b[: count // 4] = a[: count // 4]
    b[count // 4 : count // 2] = negate(a[count // 4 : count // 2])
    a[count // 2 :] = raw_bits(rng, count - count // 2)
    a = with_specials(rng, a, FP32_SPECIALS, 0.1)
    b = with_specials(rng, b, FP32_SPECIALS, 0.1)
    pairs = special_pairs(FP32_SPECIALS)
    a = np.concatenate([pairs[0], a])
    b = np.concatenate([pairs[1], b])
    await run_cell(dut, "max", {"in_a": a, "in_b": b}, model.fp32_max)


@cocotb.test()
async def bf16_mul_cell(dut):
    rng = np.random.default_rng(14)
    count = 8000
    a = bf16_values(rng, count, 60, 190)
    b = bf16_values(rng, count, 60, 190)
    edge = count // 4
    a[:edge] = bf16_values(rng, edge, 1, 20)
    b[:edge] = bf16_values(rng, edge, 100, 130)
    a[edge : 2 * edge] = bf16_values(rng, edge, 200, 254)
    b[edge : 2 * edge] = bf16_values(rng, edge, 120, 160)
    a[2 * edge : 3 * edge] = raw_bits(rng, edge, 16)
    b[2 * edge : 3 * edge] = raw_bits(rng, edge, 16)
    a = with_specials(rng, a, BF16_SPECIALS)
    b = with_specials(rng, b, BF16_SPECIALS)
    pairs = special_pairs(BF16_SPECIALS)
    a = np.concatenate([pairs[0], a])
    b = np.concatenate([pairs[1], b])
    await run_cell(dut, "bf16_mul", {"in_a": a, "in_b": b}, model.bf16_mul)


@cocotb.test()
async def p16_mul_cell(dut):
    rng = np.random.default_rng(15)
    count = 8000
    a = random_fp32(rng, count, 60, 190)
    b = bf16_values(rng, count, 60, 190)
    edge = count // 4
    a[:edge] = random_fp32(rng, edge, 1, 20)
    b[:edge] = bf16_values(rng, edge, 100, 130)
    a[edge : 2 * edge] = random_fp32(rng, edge, 200, 254)
    b[edge : 2 * edge] = bf16_values(rng, edge, 120, 160)
    a[2 * edge : 3 * edge] = raw_bits(rng, edge)
    b[2 * edge : 3 * edge] = raw_bits(rng, edge, 16)
    a = with_specials(rng, a, FP32_SPECIALS)
    b = with_specials(rng, b, BF16_SPECIALS)
    await run_cell(dut, "p16_mul", {"in_a": a, "in_b": b}, model.p16_mul)


def rounding_inputs(rng, count, drop):
    values = random_fp32(rng, count, 1, 254)
    quarter = count // 4
    # Exact ties, ties on odd and even kept bits, and values just off a tie
    tie = np.uint32(1 << (drop - 1))
    low_mask = np.uint32((1 << drop) - 1)
    values[:quarter] = (values[:quarter] & ~low_mask) | tie
    values[quarter : 2 * quarter] = (values[quarter : 2 * quarter] & ~low_mask) | (tie + np.uint32(1))
    values[2 * quarter : 3 * quarter] = (values[2 * quarter : 3 * quarter] & ~low_mask) | (tie - np.uint32(1))
    # Largest binade, where rounding can overflow
    top = random_fp32(rng, 200, 254, 254) | low_mask
    values = np.concatenate([values, top, raw_bits(rng, 2000)])
    return with_specials(rng, values, FP32_SPECIALS, 0.03)


@cocotb.test()
async def bf16_round_cell(dut):
    rng = np.random.default_rng(16)
    values = np.concatenate([np.array(FP32_SPECIALS, dtype=np.uint32), rounding_inputs(rng, 8000, 16)])
    await run_cell(dut, "bf16_round", {"in_a": values}, model.bf16_round, width=16)


@cocotb.test()
async def p16_round_cell(dut):
    rng = np.random.default_rng(17)
    values = np.concatenate([np.array(FP32_SPECIALS, dtype=np.uint32), rounding_inputs(rng, 8000, 8)])
    await run_cell(dut, "p16_round", {"in_a": values}, model.p16_round)


def exp2_inputs(rng):
    parts = [
        np.array(FP32_SPECIALS, dtype=np.uint32),
        to_float_bits([-126.0, -126.5, -127.0, -128.0, -125.99999, 127.99999, 128.0, -0.5, -1.0, -2.0**-30]),
        to_float_bits(-rng.uniform(0, 130, 8000)),
        to_float_bits(-np.arange(0, 1 << 23, 997) / 2.0**23),
        to_float_bits(rng.uniform(0, 130, 1000)),
        to_float_bits(-rng.integers(0, 130, 500).astype(np.float64)),
        negate(random_fp32(rng, 1000, 60, 127)),
        raw_bits(rng, 1000),
    ]
    return np.concatenate(parts)


@cocotb.test()
async def exp2_cell(dut):
    rng = np.random.default_rng(18)
    await run_cell(dut, "exp2", {"in_a": exp2_inputs(rng)}, model.exp2)


@cocotb.test()
async def log2_cell(dut):
    rng = np.random.default_rng(19)
    parts = [
        np.array(FP32_SPECIALS, dtype=np.uint32),
        to_float_bits([1.0, 2.0, 3.0, 1.0 + 2.0**-23, 2.0 - 2.0**-23, 16.0, 2.0**24 - 1, 0.5, 0.999]),
        random_fp32(rng, 6000, 127, 150) & 0x7FFFFFFF,
        random_fp32(rng, 2000, 127, 254) & 0x7FFFFFFF,
        (np.arange(0, 1 << 23, 1999) | (127 << 23)).astype(np.uint32),
        random_fp32(rng, 500, 1, 126),
        raw_bits(rng, 1000),
    ]
    await run_cell(dut, "log2", {"in_a": np.concatenate(parts)}, model.log2)


@cocotb.test()
async def recip_cell(dut):
    rng = np.random.default_rng(20)
    parts = [
        np.array(FP32_SPECIALS, dtype=np.uint32),
        to_float_bits([1.0, 2.0, 3.0, 1.0 + 2.0**-23, 2.0 - 2.0**-23, 2.0**126, 2.0**127, 1.5 * 2.0**126]),
        random_fp32(rng, 6000, 127, 160) & 0x7FFFFFFF,
        random_fp32(rng, 2000, 1, 254),
        (np.arange(0, 1 << 23, 1999) | (127 << 23)).astype(np.uint32),
        (random_fp32(rng, 500, 1, 254) & 0xFF800000).astype(np.uint32),
        random_fp32(rng, 300, 252, 254),
        raw_bits(rng, 1000),
    ]
    await run_cell(dut, "recip", {"in_a": np.concatenate(parts)}, model.recip)


@cocotb.test()
async def fp8_quant_cell(dut):
    rng = np.random.default_rng(21)
    count = 8000
    values = bf16_values(rng, count, 105, 140)
    scales = random_fp32(rng, count, 120, 134) & 0x7FFFFFFF
    # Ties of the E4M3 grid, including the subnormal range, at scale one
    ties = count // 4
    exponent = rng.integers(114, 136, ties, dtype=np.int64)
    fraction = (rng.integers(0, 8, ties, dtype=np.int64) << 4) | 0x8
    values[:ties] = ((rng.integers(0, 2, ties, dtype=np.int64) << 15) | (exponent << 7) | fraction).astype(np.uint32)
    scales[:ties] = model.FP32_ONE
    # Saturation and products that round at the FP32 step first
    values[ties : 2 * ties] = bf16_values(rng, ties, 130, 140)
    scales[2 * ties : 3 * ties] = random_fp32(rng, ties, 1, 254)
    values = with_specials(rng, values, BF16_SPECIALS)
    scales = with_specials(rng, scales, FP32_SPECIALS, 0.05)
    extra_values = to_float_bits([448.0, 464.0, 480.0, 2.0**-10, 3 * 2.0**-11, -(2.0**-10)]) >> 16
    values = np.concatenate([values, extra_values.astype(np.uint32)])
    scales = np.concatenate([scales, np.full(len(extra_values), model.FP32_ONE, dtype=np.uint32)])
    await run_cell(
        dut, "quant", {"in_value": values, "in_scale": scales}, model.fp8_quant, width=8, output="out_code"
    )


async def run_tree(dut, prefix, inputs, seed):
    rng = np.random.default_rng(seed)
    count = 3000
    lanes = random_fp32(rng, count * inputs, 110, 140).reshape(count, inputs)
    # Mixed magnitudes, cancellation, specials and all-zero vectors
    lanes[: count // 4] = random_fp32(rng, count // 4 * inputs, 60, 190).reshape(count // 4, inputs)
    half = inputs // 2
    lanes[count // 4 : count // 2, half:] = negate(lanes[count // 4 : count // 2, :half])
    lanes = with_specials(rng, lanes.reshape(-1), FP32_SPECIALS, 0.01).reshape(count, inputs)
    zeros = rng.integers(0, 2, (64, inputs), dtype=np.int64).astype(np.uint32) << 31
    zeros[0] = model.FP32_SIGN
    lanes = np.concatenate([zeros, lanes])
    packed = [sum(int(value) << (32 * lane) for lane, value in enumerate(row)) for row in lanes]
    await start(dut)
    log(dut, f"{prefix}: {len(packed)} vectors of {inputs} lanes, latency {LATENCY[prefix]}")
    got = await stream(dut, prefix, {"in_data": packed})
    compare(dut, prefix, {"lane0": lanes[:, 0]}, got, model.add_tree(lanes))


@cocotb.test()
async def fp32_add_tree2_cell(dut):
    await run_tree(dut, "tree2", 2, 22)


@cocotb.test()
async def fp32_add_tree16_cell(dut):
    await run_tree(dut, "tree16", 16, 23)


@cocotb.test()
async def fp32_add_tree32_cell(dut):
    await run_tree(dut, "tree32", 32, 24)


@cocotb.test()
async def fp8_to_bf16_cell(dut):
    await start(dut)
    codes = np.arange(256, dtype=np.uint32)
    got = []
    for code in codes:
        dut.fp8_in_code.value = int(code)
        await Timer(1, unit="ns")
        got.append(int(dut.fp8_out_result.value))
    compare(dut, "fp8_to_bf16", {"code": codes}, np.array(got, dtype=np.uint32), model.fp8_to_bf16(codes), 16)


@cocotb.test()
async def reset_mid_stream(dut):
    """A reset in mid-traffic drops every vector in flight and the next vector goes through."""
    await start(dut)
    for prefix in ("recip", "tree32", "add"):
        in_valid = getattr(dut, f"{prefix}_in_valid")
        out_valid = getattr(dut, f"{prefix}_out_valid")
        latency = LATENCY[prefix]
        for offset in range(1, latency + 1):
            in_valid.value = 1
            for _ in range(offset):
                await FallingEdge(dut.clk)
            in_valid.value = 0
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)

            # Drive a vector in the first cycle after reset
            dut.rst_n.value = 1
            in_valid.value = 1
            await FallingEdge(dut.clk)
            in_valid.value = 0
            for cycle in range(1, latency + 1):
                assert int(out_valid.value) == (cycle == latency), f"{prefix}: valid wrong {cycle} cycles after reset"
                await FallingEdge(dut.clk)
            assert not int(out_valid.value), f"{prefix}: extra valid after reset"
        log(dut, f"{prefix}: reset at every pipeline depth drops the vectors in flight")
