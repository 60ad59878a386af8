"""Decode and prefill at D=64, bit-identical on the smallest and the default build."""

import hashlib

import cocotb
import numpy as np
import pytest

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb

HEAD_DIM = 64


def digest(bench, jobs):
    """Hash of every output and LSE byte of the jobs, to compare builds in the log."""
    hasher = hashlib.sha256()
    for job in jobs:
        rows = bench.host.slots[job.descriptor.slot].group * job.descriptor.qtok
        out, lse = bench.host.job_outputs(job.descriptor, rows, HEAD_DIM)
        hasher.update(out.tobytes() + lse.tobytes())
    return hasher.hexdigest()[:16]


@cocotb.test()
async def decode_and_prefill_at_64(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env)
    await bench.setup()
    rng = np.random.default_rng(61)
    decode = SlotConfig(head_dim=HEAD_DIM, group=8, page=16)
    prefill = SlotConfig(head_dim=HEAD_DIM, group=4, page=32, causal=True)
    await bench.program_slot(0, decode)
    await bench.program_slot(1, prefill)

    # Decode over 19 blocks with a partial final page, and a 16-token causal chunk with its own rows
    seq = bench.host.new_sequence(1, decode)
    bench.host.fill_random(seq, 300, rng)
    decode_job = await bench.submit(0, bench.attention(seq, 0, rng), label="decode G=8 D=64 P=16 over 300 tokens")
    chunk = bench.host.new_sequence(2, prefill)
    bench.host.fill_random(chunk, 200, rng)
    qpos0 = chunk.length
    new = bench.new_rows(chunk, 16, rng)
    descriptor = bench.attention(chunk, 1, rng, qtok=16, start=0, end=chunk.length, qpos0=qpos0, new=new)
    prefill_job = await bench.submit(1, descriptor, label="prefill 64 rows G=4 D=64 P=32 causal, 16 new rows")
    await bench.wait()
    bench.check()
    bench.log.info(
        "build %s: LANES=%d, MAX_BURSTS=%d, BTC_ENTRIES=%d; output digest %s",
        cocotb.plusargs.get("sk_build", "unknown"),
        plusarg_int("sk_lanes", 512),
        plusarg_int("sk_max_bursts", 8),
        plusarg_int("sk_btc_entries", 256),
        digest(bench, [decode_job, prefill_job]),
    )
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [SMALL_BUILD, DEFAULT_BUILD], ids=["small", "default"])
def test_small_build(config):
    run_cocotb("test_small_build", config, seed=1)
