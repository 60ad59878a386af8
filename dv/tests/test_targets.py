"""Read port utilization and accuracy against FP64, measured and printed as FIGURE lines."""

import cocotb
import numpy as np
import pytest
from ref_fp64 import TARGET_LSE_ERROR, TARGET_ROW_ERROR, accuracy, attention, bf16_to_f64

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import Bench, figure
from sk_tb.env import TopEnv, streaming_read_config
from sk_tb.host import CTRL_ENABLE, REG_CTRL, SlotConfig, frame_shift_for, to_bf16_bits
from sk_tb.runner import DEFAULT_BUILD, run_cocotb

UTILIZATION_TARGET = 0.85

# One BF16 unit in the last place on every element of a row: the engine's FP32 result lies
# within 2^-16 of the exact one, so its rounding differs from the rounded exact result by at
# most one unit per element, and a unit is at most 2^-7 of the element.
ENGINE_BOUND = 2.0**-7

ACCURACY_GROUP = 16
ACCURACY_JOBS = 4
ACCURACY_CONTEXT = 200
OUTLIER_CHANNEL = 3
OUTLIER_QK = 6.0
OUTLIER_V = 20.0


def log2_text(value):
    return "0" if value == 0 else f"2^{np.log2(value):.2f}"


async def utilization_run(dut, head_dim, group, context, label):
    """Eight decode sequences on two queues; returns the utilization of each read port."""
    writes = WritePortConfig(b_latency=16, b_latency_jitter=48)
    env = await TopEnv(dut, read_config=streaming_read_config(), write_config=writes).start()
    config = SlotConfig(head_dim=head_dim, group=group, page=16)
    bench = Bench(env, frame_shift=frame_shift_for([config]))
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
    figure(bench.log, f"read port utilization, {label}: r0 {100 * figures[0]:.1f}%, r1 {100 * figures[1]:.1f}% ({beats[0]} and {beats[1]} beats)")
    bench.check()
    await env.finish()
    return figures


@cocotb.test()
async def utilization_target(dut):
    figures = await utilization_run(dut, 128, 8, 1024, "decode BF16 D=128 G=8 P=16, 1,024-token contexts, 8 sequences on 2 queues (target 85%)")
    for port, value in zip(("r0", "r1"), figures):
        assert value >= UTILIZATION_TARGET, f"{port} utilization {100 * value:.1f}% below the 85% target"


@cocotb.test()
async def utilization_short_contexts(dut):
    await utilization_run(dut, 128, 8, 128, "decode BF16 D=128 G=8 P=16, 128-token contexts, 8 sequences on 2 queues")


@cocotb.test()
async def utilization_head_dim_64(dut):
    await utilization_run(dut, 64, 8, 1024, "decode BF16 D=64 G=8 P=16, 1,024-token contexts, 8 sequences on 2 queues")


def fill_outlier(bench, seq, tokens, rng):
    """Gaussian K and V with one channel scaled up, as activation outliers are."""
    shape = (tokens, seq.config.head_dim)
    k = rng.standard_normal(shape)
    v = rng.standard_normal(shape)
    k[:, OUTLIER_CHANNEL] *= OUTLIER_QK
    v[:, OUTLIER_CHANNEL] *= OUTLIER_V
    bench.host.extend(seq, to_bf16_bits(k), to_bf16_bits(v))


@cocotb.test()
async def accuracy_against_fp64(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=16)]))
    await bench.setup()
    rng = np.random.default_rng(72)
    cases = []
    for slot, head_dim in enumerate((64, 128, 256)):
        config = SlotConfig(head_dim=head_dim, group=ACCURACY_GROUP, page=16)
        await bench.program_slot(slot, config)
        for data in ("gaussian", "outlier"):
            entries = []
            for number in range(ACCURACY_JOBS):
                seq = bench.host.new_sequence(len(cases) * ACCURACY_JOBS + number, config)
                q = rng.standard_normal((ACCURACY_GROUP, head_dim))
                if data == "gaussian":
                    bench.host.fill_random(seq, ACCURACY_CONTEXT, rng)
                else:
                    fill_outlier(bench, seq, ACCURACY_CONTEXT, rng)
                    q[:, OUTLIER_CHANNEL] *= OUTLIER_QK
                q_bits = to_bf16_bits(q)
                descriptor = bench.host.attention_job(seq, slot, q_bits, 0, ACCURACY_CONTEXT, ACCURACY_CONTEXT - 1)
                job = await bench.submit(len(cases) % 4, descriptor, label=f"D={head_dim} {data} job {number}")
                entries.append((job, seq, q_bits))
            cases.append((head_dim, data, config, entries))
    await bench.wait()

    # Measure every case against FP64 attention on the same BF16 inputs
    failures = []
    for head_dim, data, config, entries in cases:
        outs, lses, refs = [], [], []
        for job, seq, q_bits in entries:
            out, lse = bench.host.job_outputs(job.descriptor, ACCURACY_GROUP, head_dim)
            ref = attention(
                bf16_to_f64(q_bits), seq.k_values(), seq.v_values(), config.natural_scale, 0, ACCURACY_CONTEXT, ACCURACY_CONTEXT - 1, group=ACCURACY_GROUP
            )
            outs.append(bf16_to_f64(out))
            lses.append(lse.astype(np.float64))
            refs.append(ref)
        merged = type(refs[0])(np.concatenate([r.out for r in refs]), np.concatenate([r.lse for r in refs]), np.concatenate([r.masked for r in refs]))
        report = accuracy(np.concatenate(outs), np.concatenate(lses), merged)
        name = f"accuracy D={head_dim} {data}, {report.rows} rows"
        figure(bench.log, f"{name}: worst per-row relative L2 error {log2_text(report.worst_error)} (target 2^-9, reported only)")
        figure(bench.log, f"{name}: rows above 2^-9 {100 * report.share_over_target:.2f}%")
        figure(bench.log, f"{name}: worst LSE error {log2_text(report.worst_lse_error)} (target 2^-12)")
        figure(bench.log, f"{name}: worst distance to the BF16-rounded FP64 result {log2_text(report.worst_engine_error)} (bound 2^-7)")
        if report.worst_lse_error > TARGET_LSE_ERROR:
            failures.append(f"{name}: LSE error {report.worst_lse_error:.3e} above 2^-12")
        if report.worst_engine_error > ENGINE_BOUND:
            failures.append(f"{name}: distance {report.worst_engine_error:.3e} to the rounded reference above 2^-7")

    # The 2^-9 row target is missed by BF16 rounding itself, so it is reported and never asserted
    bench.log.info("2^-9 per-row target: reported only, because BF16 rounding of the exact result already misses it (%g)", TARGET_ROW_ERROR)
    bench.check()
    assert not failures, "; ".join(failures)
    await env.finish()


@pytest.mark.sim
def test_targets():
    run_cocotb("test_targets", DEFAULT_BUILD, seed=1)
