"""Directed cases from the random mix"""

import cocotb
import numpy as np
import pytest
from helpers_ext import descriptor_arrival, final_check, head_dim_for_build, record_write, service_until, start_bench

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, OUTPUT_WRITE_ID
from sk_tb.host import LINE_BYTES, CopyDescriptor, SlotConfig
from sk_tb.mix import CYCLES_SLACK
from sk_tb.runner import run_cocotb, sim_cases

# Cycles from a job's last write response to its record's AWVALID that show the record waited
RECORD_WAIT = 20


def job_writes(bench, job, rows, head_dim):
    """Output and LSE write bursts of one attention job."""
    descriptor = job.descriptor
    writes = bench.writes_of(descriptor.out_addr, 2 * rows * head_dim, ids={OUTPUT_WRITE_ID})
    return writes + bench.writes_of(descriptor.lse_addr, 4 * rows, ids={OUTPUT_WRITE_ID})


@cocotb.test()
async def record_cycles_behind_other_writes(dut):
    env, bench = await start_bench(dut, write_config=WritePortConfig(wready_stall=0.7, b_latency=2))
    rng = np.random.default_rng(16)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 48, rng)
    other = bench.host.new_sequence(2, config, max_tokens=512)
    bench.host.fill_random(other, 8, rng)
    half_frame_lines = (1 << bench.host.pages.frame_shift) // 2 // LINE_BYTES
    qtok = 16
    rows = config.group * qtok

    # Keep the W channel busy with whole-frame copies on rings 1 to 3
    for number in range(6):
        source = seq.entries[number % len(seq.entries)].page
        target = bench.host.pages.alloc()
        descriptor = CopyDescriptor(tag=bench.host.take_tag(), src_page=source, dst_page=target, k_lines=half_frame_lines, v_lines=half_frame_lines)
        await bench.submit(1 + number % 3, descriptor, label=f"copy {number} of frame {source} to {target}")

    # Finish decodes on ring 0 while copy data and the appends of ring 2 stream
    jobs = []
    for number in range(12):
        await env.cycles(150)
        descriptor = bench.attention(seq, 0, rng, qtok=qtok, start=0, end=seq.length, qpos0=seq.length - qtok)
        jobs.append(await bench.submit(0, descriptor, label=f"decode {number} among copy and append writes"))
        await bench.submit(2, bench.appending(other, 0, rng, 16, qtok=1), label=f"append {number} of 16 rows")
    await service_until(bench, lambda: all(job.record is not None for job in bench.jobs.values()), what="every record")

    # Bound the cycles field, with dispatch between the descriptor beat and the Q request and the hand-over between the last write response and the record's AWVALID
    problems = []
    longest_wait = 0
    for job in jobs:
        queries = bench.reads_of(job.descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID})
        arrival, _ = descriptor_arrival(bench, job)
        write = record_write(bench, job)
        last_response = max(txn.done_cycle for txn in job_writes(bench, job, rows, config.head_dim))
        wait = write.valid_cycle - last_response
        longest_wait = max(longest_wait, wait)
        request = min(txn.valid_cycle for txn in queries)
        bench.log.info("%s: cycles %d, descriptor beat at %d, Q request at %d, last write response at %d, record AWVALID at %d", job.label, job.record.cycles, arrival, request, last_response, write.valid_cycle)
        if job.record.cycles < last_response - request - CYCLES_SLACK:
            problems.append(f"{job.label}: record cycles {job.record.cycles}, but {last_response - request} cycles passed from its Q request at cycle {request} to its last write response")
        if job.record.cycles > write.valid_cycle - arrival + CYCLES_SLACK:
            problems.append(f"{job.label}: record cycles {job.record.cycles}, but only {write.valid_cycle - arrival} cycles passed from its descriptor beat at cycle {arrival} to its record's AWVALID")

    # Fail when no record had to wait, because then the case shows nothing
    if longest_wait < RECORD_WAIT:
        problems.append(f"no record waited {RECORD_WAIT} cycles after its job's last write response (longest {longest_wait})")
    bench.log.info("longest wait of a record after its job's last write response: %d cycles", longest_wait)
    final_check(bench, problems, "record cycles behind other writes")
    await env.finish()


# Keep to the default build, where the jobs are short enough to finish while the other writes still stream
@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__, builds=("default",)))
def test_mix_cases(config, case):
    run_cocotb("test_mix_cases", config, testcase=case)
