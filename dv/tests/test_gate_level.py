"""Short decode for the gate-level netlist"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, start_bench
from test_formats import compress_block

from sk_tb.host import PageFormat, SlotConfig
from sk_tb.runner import run_cocotb, sim_cases

HEAD_DIM = 64
PAGE = 16
TOKENS = 2 * PAGE + 9


@cocotb.test()
async def decode_bf16_and_compressed(dut):
    config = SlotConfig(head_dim=HEAD_DIM, group=2, page=PAGE)
    env, bench = await start_bench(dut, frame_configs=(config,))
    rng = np.random.default_rng(401)
    await bench.program_slot(0, config)

    # Give the sequence a BF16 block, a compressed block and a partly filled BF16 block
    seq = bench.host.new_sequence(7, config)
    bench.host.fill_random(seq, TOKENS, rng)
    k_lines, v_lines = compress_block(bench, seq, 1)
    assert seq.entries[1].format == PageFormat.COMPRESSED
    print(f"gate-level decode: {TOKENS} tokens, block 1 compressed to {k_lines} K and {v_lines} V lines", flush=True)

    # Run one decode step over every block, then check outputs, LSE and the record
    job = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=0, end=TOKENS, qpos0=TOKENS - 1), label="decode over BF16 and compressed blocks")
    await bench.wait()
    print(f"gate-level decode: record seen at cycle {env.cycle}", flush=True)
    final_check(bench, [], "decode over BF16 and compressed blocks")
    assert job.record is not None
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_gate_level(config, case):
    run_cocotb("test_gate_level", config, testcase=case)
