"""Attention smoke test of sk_top."""

import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge
from ref_fp64 import TARGET_LSE_ERROR, AttentionResult, accuracy, attention, bf16_to_f64

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig, Status, f32_bits, to_bf16_bits
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

# The engine's own error stays far below one BF16 unit in the last place, so its
# output is at most one unit (2^-7 relative) from the rounded FP64 result.
ENGINE_BOUND = 2.0**-7
LSE_MINUS_INFINITY = 0xFF800000


class IrqMonitor:
    """Cycles at which irq rose."""

    def __init__(self, env):
        self.rises = []
        cocotb.start_soon(self._run(env))

    async def _run(self, env):
        while True:
            await RisingEdge(env.dut.irq)
            self.rises.append(env.cycle)


def check_order(env, descriptor, rows, head_dim, irq_monitor):
    """The record follows every B of the job's writes, and irq follows the record's B."""
    writes = env.mem.w
    outputs = writes.transactions(descriptor.out_addr, descriptor.out_addr + rows * head_dim * 2)
    outputs += writes.transactions(descriptor.lse_addr, descriptor.lse_addr + rows * 4)
    records = writes.transactions(ids={1})
    assert outputs, "no output writes seen"
    assert all(txn.id == 0 for txn in outputs), "output or LSE write without ID 0"
    record = records[-1]
    last_output = max(txn.done_cycle for txn in outputs)
    assert record.issue_cycle > last_output, f"record issued at {record.issue_cycle}, last output B at {last_output}"
    later_rises = [cycle for cycle in irq_monitor.rises if cycle >= record.issue_cycle]
    assert later_rises and later_rises[0] > record.done_cycle, f"irq at {later_rises[:1]}, record B at {record.done_cycle}"
    env.log.info(
        "last output B at cycle %d, record AW at %d, its B at %d, irq at %d",
        last_output,
        record.issue_cycle,
        record.done_cycle,
        later_rises[0],
    )


@cocotb.test()
async def decode_and_masked_rows(dut):
    env = await TopEnv(dut).start()
    rng = np.random.default_rng(env.seed)
    head_dim = min(128, plusarg_int("sk_max_head_dim", 256))
    bench = Bench(env)
    host = bench.host
    await bench.setup()
    irq_monitor = IrqMonitor(env)

    plain = SlotConfig(head_dim=head_dim, group=8, page=16)
    causal = SlotConfig(head_dim=head_dim, group=4, page=16, causal=True)
    await bench.program_slot(0, plain)
    await bench.program_slot(1, causal)
    seq = host.new_sequence(sequence=5, config=plain)
    host.fill_random(seq, 100, rng)

    # Decode step over a partly filled final page
    q = to_bf16_bits(rng.standard_normal((8, head_dim)))
    decode = host.attention_job(seq, 0, q, start=0, end=100, qpos0=99)
    decode_ref = attention(bf16_to_f64(q), seq.k_values(), seq.v_values(), plain.natural_scale, 0, 100, 99, group=8)
    job = await bench.submit(0, decode, label="decode over a partly filled final page")
    await bench.wait()
    assert job.record.masked_rows == 0, f"masked_rows 0x{job.record.masked_rows:x}"

    out, lse = host.job_outputs(decode, 8, head_dim)
    report = accuracy(bf16_to_f64(out), lse, decode_ref)
    for line in report.lines():
        env.log.info("%s", line)
    assert report.worst_engine_error <= ENGINE_BOUND
    assert report.worst_lse_error <= TARGET_LSE_ERROR
    check_order(env, decode, 8, head_dim, irq_monitor)

    # Causal job whose first query token sees no token of the range
    q = to_bf16_bits(rng.standard_normal((8, head_dim)))
    masked = host.attention_job(seq, 1, q, start=50, end=100, qpos0=49)
    masked_ref = attention(bf16_to_f64(q), seq.k_values(), seq.v_values(), causal.natural_scale, 50, 100, 49, group=4, causal=True)
    assert masked_ref.masked_bits == 0x0F
    job = await bench.submit(1, masked, label="causal job with masked rows")
    await bench.wait()
    assert job.record.masked_rows == 0x0F, f"masked_rows 0x{job.record.masked_rows:x}"
    out, lse = host.job_outputs(masked, 8, head_dim)
    assert not out[:4].any(), "masked rows hold non-zero outputs"
    assert all(f32_bits(value) == LSE_MINUS_INFINITY for value in lse[:4]), "masked rows without LSE minus infinity"
    live_ref = AttentionResult(masked_ref.out[4:], masked_ref.lse[4:], masked_ref.masked[4:])
    report = accuracy(bf16_to_f64(out[4:]), lse[4:], live_ref)
    for line in report.lines():
        env.log.info("%s", line)
    assert report.worst_engine_error <= ENGINE_BOUND

    bench.check()
    assert all(record.status == Status.SUCCESS for record in host.records)
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_attention_smoke(config, case):
    run_cocotb("test_attention_smoke", config, testcase=case)
