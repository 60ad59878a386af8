# Arithmetic unit tests

import math
import os
import subprocess
import sys
from pathlib import Path

import cocotb_tools.runner
import numpy as np
import pytest
from cocotb_tools.check_results import get_results

import arith_model as model

HERE = Path(__file__).resolve().parent
REPOSITORY = HERE.parents[2]

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

CELL_TESTS = [
    "fp32_add_cell",
    "fp32_mul_cell",
    "fp32_max_cell",
    "bf16_mul_cell",
    "p16_mul_cell",
    "bf16_round_cell",
    "p16_round_cell",
    "exp2_cell",
    "log2_cell",
    "recip_cell",
    "fp8_quant_cell",
    "fp8_to_bf16_cell",
    "fp32_add_tree2_cell",
    "fp32_add_tree16_cell",
    "fp32_add_tree32_cell",
    "reset_mid_stream",
]


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    root = Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim"))
    if not root.is_absolute():
        root = REPOSITORY / root
    return (root / "arith").resolve()


def report(message):
    print(f"[arith] {message}", flush=True)


@pytest.fixture(scope="module")
def simulator():
    rtl = rtl_root()
    build_dir = build_root() / "cells"
    report(f"building the cell testbench in {build_dir}")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=[HERE / "sk_arith_tb.sv"],
        hdl_toplevel="sk_arith_tb",
        build_dir=build_dir,
        build_args=[
            "--assert",
            "-F",
            str(rtl / "arith" / "arith.f"),
            str(rtl / "checkers" / "sk_reset_chk.sv"),
            "-F",
            str(rtl / "checkers" / "sk_arith_chk.f"),
        ],
    )
    return runner, build_dir


@pytest.mark.parametrize("testcase", CELL_TESTS)
def test_cell(simulator, testcase):
    runner, build_dir = simulator
    results = runner.test(
        test_module="arith_tb",
        hdl_toplevel="sk_arith_tb",
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=1,
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / f"{testcase}.xml"),
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} cocotb tests failed"


# Accuracy of the function units against binary64


def fp32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def result_values(bits):
    return model.as_float(bits)


def test_exp2_accuracy():
    """Every fraction of the fixed-point grid, then random inputs over the domain."""
    fixed = -np.arange(1 << 23, dtype=np.int64)
    integer, mantissa = model.exp2_fixed(fixed)
    assert mantissa.min() >= 1 << 26 and mantissa.max() <= (1 << 27) - 16, "exp2 mantissa out of range"
    report(f"exp2 mantissa peaks at {int(mantissa.max()):#x}, so rounding never carries")

    grid = -np.arange(1 << 23, dtype=np.float64) / 2.0**23
    got = result_values(model.exp2(fp32_bits(grid)))
    grid_error = np.max(np.abs(got - np.exp2(grid)) / np.exp2(grid))
    report(f"exp2 grid of 2^23 fractions: worst relative error 2^{math.log2(grid_error):.2f}")

    rng = np.random.default_rng(31)
    samples = np.concatenate(
        [
            -rng.uniform(0, 126, 2_000_000),
            -np.exp2(rng.uniform(-40, 0, 500_000)),
            rng.uniform(0, 127.9, 200_000),
        ]
    ).astype(np.float32)
    got = result_values(model.exp2(fp32_bits(samples)))
    exact = np.exp2(samples.astype(np.float64))
    normal = (exact >= 2.0**-126) & (exact < 2.0**128)
    random_error = np.max(np.abs(got[normal] - exact[normal]) / exact[normal])
    report(f"exp2 random inputs: worst relative error 2^{math.log2(random_error):.2f}")

    below = samples.astype(np.float64) < -127
    assert np.all(got[below] == 0), "exp2 results below the normal range must be +0"
    assert max(grid_error, random_error) <= 2.0**-20


def log2_excess(bits):
    """Absolute error of log2 beyond half an ulp of each result, and the plain error."""
    got = result_values(model.log2(bits))
    exact = np.log2(model.as_float(bits))
    error = np.abs(got - exact)
    half_ulp = np.exp2(np.floor(np.log2(np.maximum(got, 2.0**-126))) - 24)
    return float(np.max(error - half_ulp)), float(np.max(error))


def test_log2_accuracy():
    """Every significand of the fixed-point part and of five binades, then random inputs."""
    fraction = np.arange(1 << 23, dtype=np.int64)
    fixed = model.log2_fixed(fraction)
    assert fixed.min() >= 0 and fixed.max() < 1 << 30, "log2 fraction out of range"
    fixed_error = np.max(np.abs(fixed / 2.0**30 - np.log2(1 + fraction / 2.0**23)))
    report(f"log2 fixed-point part: worst absolute error 2^{math.log2(fixed_error):.2f}")
    assert fixed_error <= 2.0**-25

    worst_small = 0.0
    worst_excess = 0.0
    for integer in (0, 1, 2, 3, 23):
        excess, error = log2_excess(((127 + integer) << 23) | fraction)
        worst_excess = max(worst_excess, excess)
        if integer < 4:
            worst_small = max(worst_small, error)
    report(f"log2 for l in [1, 16): worst absolute error 2^{math.log2(worst_small):.2f}")

    rng = np.random.default_rng(33)
    samples = ((rng.integers(127, 255, 3_000_000) << 23) | rng.integers(0, 1 << 23, 3_000_000)).astype(np.uint32)
    excess, _ = log2_excess(samples)
    worst_excess = max(worst_excess, excess)
    report(f"log2 for l >= 1: error beyond half an ulp at most 2^{math.log2(worst_excess):.2f}")
    assert worst_small <= 2.0**-22
    assert worst_excess <= 2.0**-25


def test_recip_accuracy():
    """Every significand, which fixes the relative error at every exponent."""
    fraction = np.arange(1, 1 << 23, dtype=np.int64)
    estimate, error0, error1 = model.recip_fixed(fraction)
    assert error0.max() < 1 << 14 and error1.max() < 1 << 17, "Newton error terms exceed their widths"
    assert estimate.min() >= 1 << 27, "reciprocal estimate below 0.5"
    assert estimate.max() < (1 << 28) - 8, "reciprocal rounding could carry"
    report(f"recip estimate within [{int(estimate.min()):#x}, {int(estimate.max()):#x}], rounding never carries")

    bits = (127 << 23) | np.arange(1 << 23, dtype=np.int64)
    got = result_values(model.recip(bits))
    exact = 1.0 / model.as_float(bits)
    worst = np.max(np.abs(got - exact) / exact)
    report(f"recip over every significand: worst relative error 2^{math.log2(worst):.2f}")

    rng = np.random.default_rng(32)
    samples = fp32_bits(np.exp2(rng.uniform(-125, 125, 1_000_000)))
    got = result_values(model.recip(samples))
    exact = 1.0 / model.as_float(samples)
    random_worst = np.max(np.abs(got - exact) / exact)
    report(f"recip random exponents: worst relative error 2^{math.log2(random_worst):.2f}")
    assert max(worst, random_worst) <= 2.0**-22


def test_tables_current():
    """The committed tables match their generator."""
    result = subprocess.run(
        [sys.executable, str(REPOSITORY / "scripts" / "gen_arith_tables.py"), "--check"],
        capture_output=True,
        text=True,
    )
    print(result.stdout, end="")
    assert result.returncode == 0, result.stdout + result.stderr
