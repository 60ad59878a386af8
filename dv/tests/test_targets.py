"""Read port utilization and accuracy against FP64"""

import cocotb
import numpy as np
import pytest
from ref_fp64 import TARGET_LSE_ERROR, TARGET_ROW_ERROR, AttentionResult, accuracy, attention, bf16_to_f64, round_bf16, token_mask

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import Bench, figure, targets_apply
from sk_tb.env import TopEnv, streaming_read_config
from sk_tb.host import CTRL_ENABLE, REG_CTRL, SlotConfig, Status, frame_shift_for, to_bf16_bits
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

UTILIZATION_TARGET = 0.85
TARGET_CONTEXT = 1024
OTHER_BUILD_CONTEXT = 256

# Distance bound to the FP64 result rounded to BF16, from the arithmetic specification
ENGINE_BOUND = 2.0**-7

ACCURACY_GROUP = 16
ACCURACY_QUERY_TOKENS = 4
ACCURACY_CONTEXT = TARGET_CONTEXT
# Fewer rows at the larger head dimensions, because the simulated cycles grow with rows x tokens x D
ACCURACY_ROWS = {64: 256, 128: 192, 256: 128}
ACCURACY_ROWS_OTHER_BUILDS = 256
ACCURACY_CONTEXT_OTHER_BUILDS = 32
TILE_TOKENS = 16
DATA_KINDS = ("gaussian", "outlier")
OUTLIER_CHANNEL = 3
OUTLIER_QK = 6.0
OUTLIER_V = 20.0

# A failure message that holds this phrase and nothing else is the listed miss of the row target
ROW_TARGET_ONLY = "only the 2^-9 row target is missed"


def log2_text(value):
    return "0" if value == 0 else f"2^{np.log2(value):.2f}"


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def utilization_run(dut, head_dim, group, context, label):
    """Eight decode sequences on two queues; returns the bench and the utilization of each read port.

    Builds other than the default one run a quarter of a long context, because they only report.
    """
    writes = WritePortConfig(b_latency=16, b_latency_jitter=48)
    env = await TopEnv(dut, read_config=streaming_read_config(), write_config=writes).start()
    config = SlotConfig(head_dim=head_dim_for_build(head_dim), group=group, page=16)
    bench = Bench(env, frame_shift=frame_shift_for([config]))
    if not targets_apply(bench.build):
        context = min(context, OTHER_BUILD_CONTEXT)
    await bench.setup(enable=False)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(71)

    # Submit every job before enabling, so that the run starts at the first descriptor read
    for number in range(8):
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, context, rng)
        await bench.submit(number % 2, bench.attention(seq, 0, rng), label=f"sequence {number} decode over {context} tokens")
    first = [len(port.log) for port in (env.mem.r0, env.mem.r1)]
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    figures = [port.utilisation(start) for port, start in zip((env.mem.r0, env.mem.r1), first)]
    beats = [sum(txn.length for txn in port.log[start:]) for port, start in zip((env.mem.r0, env.mem.r1), first)]
    label = label.format(head_dim=config.head_dim, context=f"{context:,}")
    figure(bench.log, f"read port utilization, {label}: r0 {100 * figures[0]:.1f}%, r1 {100 * figures[1]:.1f}% ({beats[0]} and {beats[1]} beats)")
    bench.check()
    await env.finish()
    return bench, figures


@cocotb.test()
async def utilization_target(dut):
    bench, figures = await utilization_run(dut, 128, 8, TARGET_CONTEXT, "decode BF16 D={head_dim} G=8 P=16, {context}-token contexts, 8 sequences on 2 queues (target 85%)")
    if not targets_apply(bench.build):
        bench.log.info("the 85%% target belongs to the default build, so this build's figure is reported only")
        return
    for port, value in zip(("r0", "r1"), figures):
        assert value >= UTILIZATION_TARGET, f"{port} utilization {100 * value:.1f}% below the 85% target"


@cocotb.test()
async def utilization_short_contexts(dut):
    await utilization_run(dut, 128, 8, 128, "decode BF16 D={head_dim} G=8 P=16, {context}-token contexts, 8 sequences on 2 queues")


@cocotb.test()
async def utilization_head_dim_64(dut):
    await utilization_run(dut, 64, 8, TARGET_CONTEXT, "decode BF16 D={head_dim} G=8 P=16, {context}-token contexts, 8 sequences on 2 queues")


def fill_outlier(bench, seq, tokens, rng):
    """Gaussian K and V with one channel scaled up, as activation outliers are."""
    shape = (tokens, seq.config.head_dim)
    k = rng.standard_normal(shape)
    v = rng.standard_normal(shape)
    k[:, OUTLIER_CHANNEL] *= OUTLIER_QK
    v[:, OUTLIER_CHANNEL] *= OUTLIER_V
    bench.host.extend(seq, to_bf16_bits(k), to_bf16_bits(v))


def ulp_violations(out, ref):
    """Rows with an output further than one BF16 unit in the last place, at the row's largest magnitude, from bf16(o_ref)."""
    rounded = round_bf16(ref)
    largest = np.abs(rounded).max(axis=1)
    exponent = np.floor(np.log2(np.where(largest > 0, largest, 1.0)))
    unit = np.where(largest > 0, np.exp2(exponent - 7), 0.0)
    return np.flatnonzero((np.abs(out - rounded) > unit[:, None]).any(axis=1))


async def accuracy_run(dut, head_dim, data):
    """Decode jobs of one data kind at one head dimension, measured against FP64 attention."""
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=16)]))
    await bench.setup()
    rng = np.random.default_rng([72 + head_dim, DATA_KINDS.index(data)])
    config = SlotConfig(head_dim=head_dim, group=ACCURACY_GROUP, page=16)
    await bench.program_slot(0, config)

    # Check the rejection of a head dimension this build does not hold
    if head_dim > plusarg_int("sk_max_head_dim", 256):
        context = ACCURACY_CONTEXT_OTHER_BUILDS
        seq = bench.host.new_sequence(0, config)
        bench.host.fill_random(seq, context, rng)
        q_bits = to_bf16_bits(rng.standard_normal((ACCURACY_GROUP, head_dim)))
        job = await bench.submit(0, bench.host.attention_job(seq, 0, q_bits, 0, context, context - 1), label=f"D={head_dim} job on a smaller build")
        bench.expect_status(job, Status.BAD_DESCRIPTOR)
        await bench.wait()
        bench.check()
        bench.log.info("D=%d is above this build's MAX_HEAD_DIM, and the job completed with bad descriptor", head_dim)
        await env.finish()
        return

    rows_per_job = ACCURACY_GROUP * ACCURACY_QUERY_TOKENS
    if targets_apply(bench.build):
        rows, context = ACCURACY_ROWS[head_dim], ACCURACY_CONTEXT
    else:
        rows, context = ACCURACY_ROWS_OTHER_BUILDS, ACCURACY_CONTEXT_OTHER_BUILDS
    qpos0 = context - ACCURACY_QUERY_TOKENS

    # Check that the query tokens sit at the end of the context and that every row sees all of it
    seen = token_mask(rows_per_job, ACCURACY_GROUP, np.arange(context), 0, context, qpos0, config.causal, config.window).sum(axis=1)
    assert (seen == context).all(), f"rows see {seen.min()} to {seen.max()} of {context} tokens"
    bench.log.info("every row sees all %d tokens, %d tiles, from query positions %d to %d", context, context // TILE_TOKENS, qpos0, context - 1)

    # Submit every job
    entries = []
    for number in range(rows // rows_per_job):
        seq = bench.host.new_sequence(number, config)
        q = rng.standard_normal((rows_per_job, head_dim))
        if data == "gaussian":
            bench.host.fill_random(seq, context, rng)
        else:
            fill_outlier(bench, seq, context, rng)
            q[:, OUTLIER_CHANNEL] *= OUTLIER_QK
        q_bits = to_bf16_bits(q)
        descriptor = bench.host.attention_job(seq, 0, q_bits, 0, context, qpos0)
        job = await bench.submit(number % 4, descriptor, label=f"D={head_dim} {data} job {number}")
        entries.append((job, seq, q_bits))
    bench.log.info("submitted %d jobs of %d rows over %d tokens at D=%d", len(entries), rows_per_job, context, head_dim)
    await bench.wait(timeout_cycles=1_000_000)
    bench.check()

    # Measure the engine and the rounded FP64 result against FP64 attention on the same inputs
    outs, lses, refs = [], [], []
    for job, seq, q_bits in entries:
        out, lse = bench.host.job_outputs(job.descriptor, rows_per_job, head_dim)
        ref = attention(bf16_to_f64(q_bits), seq.k_values(), seq.v_values(), config.natural_scale, 0, context, qpos0, group=ACCURACY_GROUP)
        outs.append(bf16_to_f64(out))
        lses.append(lse.astype(np.float64))
        refs.append(ref)
    merged = AttentionResult(np.concatenate([r.out for r in refs]), np.concatenate([r.lse for r in refs]), np.concatenate([r.masked for r in refs]))
    engine_out = np.concatenate(outs)
    engine = accuracy(engine_out, np.concatenate(lses), merged)
    rounded = accuracy(round_bf16(merged.out), merged.lse.astype(np.float32).astype(np.float64), merged)
    name = f"accuracy D={head_dim} {data}, {engine.rows} rows of {context:,} tokens"
    figure(bench.log, f"{name}: worst per-row relative L2 error {log2_text(engine.worst_error)}, FP64 rounded to BF16 {log2_text(rounded.worst_error)} (target 2^-9)")
    figure(bench.log, f"{name}: rows above 2^-9 {100 * engine.share_over_target:.2f}%, FP64 rounded to BF16 {100 * rounded.share_over_target:.2f}%")
    figure(bench.log, f"{name}: worst LSE error {log2_text(engine.worst_lse_error)}, FP64 rounded to FP32 {log2_text(rounded.worst_lse_error)} (target 2^-12)")
    figure(bench.log, f"{name}: worst distance to the FP64 result rounded to BF16 {log2_text(engine.worst_engine_error)} (bound 2^-7)")

    # Check the engine bound of the arithmetic specification on every build
    failures = []
    off = ulp_violations(engine_out, merged.out)
    if off.size:
        failures.append(f"{name}: {off.size} rows with an output more than one BF16 unit from the rounded FP64 result, first row {off[0]}")
    if engine.worst_engine_error > ENGINE_BOUND:
        failures.append(f"{name}: distance {log2_text(engine.worst_engine_error)} to the rounded FP64 result above 2^-7")
    await env.finish()

    # Check the targets on the default build only
    if not targets_apply(bench.build):
        bench.log.info("the accuracy targets belong to the default build, so this build's figures are reported only")
        assert not failures, "; ".join(failures)
        return
    if engine.worst_lse_error > TARGET_LSE_ERROR:
        failures.append(f"{name}: LSE error {log2_text(engine.worst_lse_error)} above 2^-12")
    row_miss = f"{name}: worst row {log2_text(engine.worst_error)}, {100 * engine.share_over_target:.2f}% of rows above 2^-9"
    missed = engine.worst_error > TARGET_ROW_ERROR
    assert not failures, "; ".join(failures + ([row_miss] if missed else []))
    assert not missed, f"{ROW_TARGET_ONLY}: {row_miss}"


@cocotb.test()
async def accuracy_d64_gaussian(dut):
    await accuracy_run(dut, 64, "gaussian")


@cocotb.test()
async def accuracy_d64_outlier(dut):
    await accuracy_run(dut, 64, "outlier")


@cocotb.test()
async def accuracy_d128_gaussian(dut):
    await accuracy_run(dut, 128, "gaussian")


@cocotb.test()
async def accuracy_d128_outlier(dut):
    await accuracy_run(dut, 128, "outlier")


@cocotb.test()
async def accuracy_d256_gaussian(dut):
    await accuracy_run(dut, 256, "gaussian")


@cocotb.test()
async def accuracy_d256_outlier(dut):
    await accuracy_run(dut, 256, "outlier")


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_targets(config, case):
    run_cocotb("test_targets", config, testcase=case)
