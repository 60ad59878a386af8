"""Copy against appends, and the sequence hazard against held append writes."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, COPY_READ_ID, Bench
from sk_tb.env import TopEnv
from sk_tb.host import CopyDescriptor, SlotConfig, frame_shift_for
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

SLOW_READ_CYCLES = 3000
HOLD_CYCLES = 6000
LINE_BYTES = 64


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


@cocotb.test()
async def copy_after_slow_append(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(81)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 20, rng)

    # The appending job's new-row read takes 3,000 cycles more than usual
    first_row = seq.length
    descriptor = bench.appending(seq, 0, rng, 3, qtok=1)
    env.mem.add_delay(descriptor.new_addr, 2 * 3 * config.head_dim * 2, SLOW_READ_CYCLES, write=False)
    appending = await bench.submit(0, descriptor, label="job appending rows 20 to 22 with a slow new-row read")
    deadline = env.cycle + 20_000
    while not bench.reads_of(descriptor.new_addr, 64, ids={CONTROL_READ_ID}):
        assert env.cycle < deadline, "new-row read never issued"
        await env.cycles(16)
    slow = bench.reads_of(descriptor.new_addr, 64, ids={CONTROL_READ_ID})[0]
    bench.log.info("new-row read issued at cycle %d", slow.issue_cycle)

    # A copy of the page on another ring, placed while that read is outstanding
    source = seq.entries[1].page
    target = bench.host.pages.alloc()
    lines = config.plane_bytes() // LINE_BYTES
    copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=source, dst_page=target, k_lines=lines, v_lines=lines)
    copy_job = await bench.submit(1, copy, label=f"copy of frame {source} to frame {target}")
    assert slow.done_cycle is None, "the new-row read finished before the copy was placed"
    await bench.wait()

    # The copy read the page only after the appended rows were acknowledged
    copy_reads = bench.reads_of(bench.host.pages.frame_address(source), 1 << bench.host.pages.frame_shift, ids={COPY_READ_ID})
    appends = bench.append_writes(seq, first_row, 3)
    assert copy_reads, "no copy reads seen"
    assert appends and all(txn.id == APPEND_WRITE_ID for txn in appends)
    first_copy = min(txn.issue_cycle for txn in copy_reads)
    last_append = max(txn.done_cycle for txn in appends)
    bench.log.info("first copy read at cycle %d, last append B at cycle %d", first_copy, last_append)
    assert first_copy > last_append, f"copy read at cycle {first_copy} before the append B at cycle {last_append}"
    bench.check()
    bench.log.info("%s and %s match the model, the copy holds the appended rows", appending.label, copy_job.label)
    await env.finish()


@cocotb.test()
async def hazard_with_held_append_data(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(82)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(2, config)
    bench.host.fill_random(seq, 31, rng)
    other = bench.host.new_sequence(3, config)
    bench.host.fill_random(other, 200, rng)

    # Hold W beats of append writes; the first job still computes and frees its context
    env.mem.hold_writes({APPEND_WRITE_ID}, data=True)
    first_row = seq.length
    first = await bench.submit(0, bench.appending(seq, 0, rng, 1), label="first job appends row 31")
    await bench.wait_dispatched(first)
    second = await bench.submit(1, bench.appending(seq, 0, rng, 1), label="second job appends row 32 and reads row 31")
    unrelated = await bench.submit(2, bench.attention(other, 0, rng), label="decode on another sequence")
    await env.cycles(HOLD_CYCLES)
    await bench.collect()
    assert not bench.reads_of(second.descriptor.q_addr, 64, ids={CONTROL_READ_ID}), "second job dispatched while the append data is held"
    assert second.record is None and first.record is None
    env.mem.release_writes()
    bench.log.info("append data released at cycle %d", env.cycle)
    await bench.wait()
    bench.check()
    bench.check_after(second, bench.append_writes(seq, first_row, 1), first.label)
    assert unrelated.record.status == 0
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_ordering(config, case):
    run_cocotb("test_ordering", config, testcase=case)
