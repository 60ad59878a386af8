"""Short decode for the gate-level netlist"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, frame_span, poll_until, start_bench
from test_formats import compress_block

from sk_tb.axi_mem import RESP_SLVERR
from sk_tb.bench import KV_READ_IDS
from sk_tb.host import RING_CTRL_ABORT, PageFormat, SlotConfig, Status
from sk_tb.runner import run_cocotb, sim_cases

HEAD_DIM = 64
PAGE = 16
TOKENS = 2 * PAGE + 9
STOP_TOKENS = 3 * PAGE
SLOW_KV = 400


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


def kv_reads_open(bench, seq):
    spans = [frame_span(bench, entry.page) for entry in seq.entries]
    return [txn for start, end in spans for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn.done_cycle is None]


@cocotb.test()
async def kv_error_and_abort(dut):
    config = SlotConfig(head_dim=HEAD_DIM, group=2, page=PAGE)
    env, bench = await start_bench(dut, frame_configs=(config,))
    rng = np.random.default_rng(402)
    await bench.program_slot(0, config)

    # Give ring 0 a job whose second K page fails, and ring 1 a slow job to abort
    failing = bench.host.new_sequence(8, config)
    doomed = bench.host.new_sequence(9, config)
    survivor = bench.host.new_sequence(10, config)
    for seq in (failing, doomed, survivor):
        bench.host.fill_random(seq, STOP_TOKENS, rng)
    error_start, _ = frame_span(bench, failing.entries[1].page)
    env.mem.inject_error(error_start, 64, write=False, resp=RESP_SLVERR)
    for entry in doomed.entries:
        start, end = frame_span(bench, entry.page)
        env.mem.add_delay(start, end - start, SLOW_KV, write=False)
    print(f"gate-level stop paths: K read error at 0x{error_start:x}, ring 1 reads delayed by {SLOW_KV} cycles", flush=True)

    # Start both jobs, then abort ring 1 while its bursts are in flight
    failed_job = await bench.submit(0, bench.attention(failing, 0, rng, qtok=1, start=0, end=STOP_TOKENS, qpos0=STOP_TOKENS - 1), label="job with a K read error")
    aborted_job = await bench.submit(1, bench.attention(doomed, 0, rng, qtok=1, start=0, end=STOP_TOKENS, qpos0=STOP_TOKENS - 1), label="job on the aborted ring")
    failed_job.allowed = {Status.BUS_ERROR}
    aborted_job.allowed = {Status.ABORTED}
    await poll_until(bench, lambda: bool(kv_reads_open(bench, doomed)), what="a KV burst of the ring 1 job in flight")
    await bench.host.set_ring_control(1, RING_CTRL_ABORT)
    print(f"gate-level stop paths: ring 1 aborted at cycle {env.cycle}", flush=True)

    # Run a job on ring 0 after both stops and compare it with the model
    await bench.wait(jobs=[failed_job, aborted_job])
    clean_job = await bench.submit(0, bench.attention(survivor, 0, rng, qtok=1, start=0, end=STOP_TOKENS, qpos0=STOP_TOKENS - 1), label="job after both stops")
    await bench.wait()
    print(f"gate-level stop paths: last record at cycle {env.cycle}", flush=True)
    problems = []
    if failed_job.record.status != Status.BUS_ERROR:
        problems.append(f"{failed_job.label}: {failed_job.record.status_name}, expected bus error")
    if aborted_job.record.status != Status.ABORTED:
        problems.append(f"{aborted_job.label}: {aborted_job.record.status_name}, expected aborted")
    if clean_job.record.status != Status.SUCCESS:
        problems.append(f"{clean_job.label}: {clean_job.record.status_name}")
    final_check(bench, problems, "KV read error and abort")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_gate_level(config, case):
    run_cocotb("test_gate_level", config, testcase=case)
