"""Invalidation fence: migrations under running jobs, and the migration utilization target."""

import cocotb
import numpy as np
import pytest

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import Bench, figure
from sk_tb.env import TopEnv, streaming_read_config
from sk_tb.host import CTRL_ENABLE, LINE_BYTES, REG_CTRL, CopyDescriptor, InvalidateDescriptor, SlotConfig, frame_shift_for
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb

MIGRATION_TARGET = 0.75
MIGRATION_STRIDE = 16


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


class Migration:
    """Move one block to a new frame the way the host procedure says, one step per record.

    Steps: copy to the new frame, wait for its record, rewrite the entry,
    invalidate (by sequence or all), wait for that record, then poison the old
    frame, which the engine must never read again.
    """

    def __init__(self, bench, seq, block, queue, every=False):
        self.bench = bench
        self.seq = seq
        self.block = block
        self.queue = queue
        self.every = every
        self.old = seq.entries[block].page
        self.new = bench.host.pages.alloc()
        self.job = None
        self.step = "idle"

    async def start(self):
        lines = self.seq.config.plane_bytes() // LINE_BYTES
        copy = CopyDescriptor(tag=self.bench.host.take_tag(), src_page=self.old, dst_page=self.new, k_lines=lines, v_lines=lines)
        label = f"copy of sequence {self.seq.sequence} block {self.block} to frame {self.new}"
        self.job = await self.bench.submit(self.queue, copy, label=label)
        self.step = "copy"

    async def advance(self):
        """Take the next step once the current record is in; returns True when the migration is done."""
        if self.step == "done" or self.job is None or self.job.record is None:
            return self.step == "done"
        if self.step == "copy":
            self.seq.entries[self.block].page = self.new
            self.bench.host.write_entry(self.seq, self.block)
            sequence = None if self.every else self.seq.sequence
            invalidate = InvalidateDescriptor(tag=self.bench.host.take_tag(), sequence=sequence)
            what = "all" if self.every else f"sequence {self.seq.sequence}"
            self.job = await self.bench.submit(self.queue, invalidate, label=f"invalidate {what} after moving block {self.block}")
            self.step = "invalidate"
        elif self.step == "invalidate":
            self.bench.poison_frame(self.old)
            self.bench.host.pages.free(self.old)
            self.step = "done"
        return self.step == "done"


async def run_with_migrations(bench, migrations, concurrent=1):
    """Collect records and advance up to concurrent migrations until every job and migration is done."""
    pending = list(migrations)
    active = []
    while pending or active or bench.open_jobs():
        while pending and len(active) < concurrent:
            migration = pending.pop(0)
            await migration.start()
            active.append(migration)
        try:
            await bench.env.wait_irq(2_000)
        except AssertionError:
            pass
        await bench.collect()
        for migration in list(active):
            if await migration.advance():
                active.remove(migration)


@cocotb.test()
async def migrate_under_running_jobs(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    rng = np.random.default_rng(121)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    sequences = [bench.host.new_sequence(number, config) for number in range(3)]
    for seq in sequences:
        bench.host.fill_random(seq, 800, rng)

    # Long decodes on every sequence, and the same sequences' blocks moved while they run
    for number, seq in enumerate(sequences):
        await bench.submit(number, bench.attention(seq, 0, rng), label=f"decode of sequence {seq.sequence} over 800 tokens")
        await bench.submit(number, bench.attention(seq, 0, rng, start=100, end=700, qpos0=699), label=f"decode of sequence {seq.sequence} over [100, 700)")
    migrations = [Migration(bench, sequences[number % 3], block, 3, every=number % 4 == 3) for number, block in enumerate((5, 30, 43, 2, 40, 20, 11, 35))]
    await run_with_migrations(bench, migrations, concurrent=2)
    for seq in sequences:
        await bench.submit(seq.sequence, bench.attention(seq, 0, rng), label=f"decode of sequence {seq.sequence} after the moves")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def migration_utilization(dut):
    writes = WritePortConfig(b_latency=16, b_latency_jitter=48)
    env = await TopEnv(dut, read_config=streaming_read_config(), write_config=writes).start()
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    bench = Bench(env, frame_shift=frame_shift_for([config]))
    await bench.setup(enable=False)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(122)
    sequences = []
    for number in range(8):
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, 1024, rng)
        sequences.append(seq)
        await bench.submit(number % 2, bench.attention(seq, 0, rng), label=f"sequence {number} decode over 1,024 tokens")

    # One page in sixteen of every sequence moved while the decodes run
    blocks = len(sequences[0].entries)
    migrations = [Migration(bench, seq, block, 2 + number % 2) for number, seq in enumerate(sequences) for block in range(3, blocks, MIGRATION_STRIDE)]
    first = [len(port.log) for port in (env.mem.r0, env.mem.r1)]
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await run_with_migrations(bench, migrations, concurrent=2)
    figures = [port.utilisation(start) for port, start in zip((env.mem.r0, env.mem.r1), first)]
    figure(
        bench.log,
        f"read port utilization with one page in 16 migrated ({len(migrations)} migrations), decode D={config.head_dim} G=8 P=16, "
        f"1,024-token contexts, 8 sequences on 2 queues (target 75%): r0 {100 * figures[0]:.1f}%, r1 {100 * figures[1]:.1f}%",
    )
    bench.check()

    # The target holds for the default build; other builds only report their figure
    if (bench.build.lanes, bench.build.max_bursts) != (512, 8):
        bench.log.info("utilization target not asserted on a build with LANES=%d, MAX_BURSTS=%d", bench.build.lanes, bench.build.max_bursts)
        await env.finish()
        return
    for port, value in zip(("r0", "r1"), figures):
        assert value >= MIGRATION_TARGET, f"{port} utilization {100 * value:.1f}% with migrations, below the 75% target"
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_fence(config):
    run_cocotb("test_fence", config, seed=1)
