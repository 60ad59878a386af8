"""Page migration under running jobs and the migration target"""

import cocotb
import numpy as np
import pytest
from helpers_ext import (
    FenceCheck,
    Migration,
    MigrationQueue,
    final_check,
    frame_span,
    head_dim_for_build,
    kv_reads_of_frame,
    plane_lines,
    poison_frame,
    service_until,
    start_bench,
)

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, COPY_READ_ID, figure, targets_apply
from sk_tb.env import streaming_read_config
from sk_tb.host import CTRL_ENABLE, REG_CTRL, CopyDescriptor, InvalidateDescriptor, SlotConfig
from sk_tb.runner import run_cocotb, sim_cases

MIGRATION_TARGET = 0.75
MIGRATION_STRIDE = 16
MIGRATION_RING = 2
CONCURRENT_MIGRATIONS = 4
SLOW_NEW_ROWS = 3000


def port_figures(bench, first):
    ports = (bench.env.mem.r0, bench.env.mem.r1)
    return [port.utilisation(start) for port, start in zip(ports, first)]


def log_marks(bench):
    return [len(port.log) for port in (bench.env.mem.r0, bench.env.mem.r1)]


async def decode_run(bench, seqs, queries, label, migrations=None):
    """Eight decodes on two rings, submitted before ENABLE so that the run starts at the first descriptor."""
    await bench.env.apb.write(REG_CTRL, 0)
    jobs = []
    for number, (seq, q_bits) in enumerate(zip(seqs, queries)):
        descriptor = bench.host.attention_job(seq, 0, q_bits, 0, seq.length, seq.length - 1)
        jobs.append(await bench.submit(number % 2, descriptor, label=f"{label}: decode of sequence {seq.sequence}"))
    queue = MigrationQueue(migrations or [], CONCURRENT_MIGRATIONS)
    await queue.step()
    first = log_marks(bench)
    started = bench.env.cycle
    await bench.env.apb.write(REG_CTRL, CTRL_ENABLE)

    # Service records and migrations
    await service_until(bench, lambda: queue.done and all(job.record for job in jobs), step=queue.step, timeout_cycles=600_000, what=f"the end of the {label} run")
    decodes_done = max(job.seen_cycle for job in jobs)
    late = [move for move in queue.finished if move.invalidate.seen_cycle > decodes_done]
    bench.log.info("%s: %d cycles, %d migrations, %d of them finished after the last decode", label, bench.env.cycle - started, len(queue.finished), len(late))
    return jobs, port_figures(bench, first), queue, late


def same_outputs(bench, plain, moved, config):
    problems = []
    for before, after in zip(plain, moved):
        rows = config.group
        out_before, lse_before = bench.host.job_outputs(before.descriptor, rows, config.head_dim)
        out_after, lse_after = bench.host.job_outputs(after.descriptor, rows, config.head_dim)
        if not np.array_equal(out_before, out_after) or not np.array_equal(lse_before.view(np.uint32), lse_after.view(np.uint32)):
            problems.append(f"{after.label}: outputs differ from {before.label}")
    return problems


@cocotb.test()
async def migrate_under_running_jobs(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(121)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    sequences = [bench.host.new_sequence(number, config) for number in range(3)]
    for seq in sequences:
        bench.host.fill_random(seq, 800, rng)

    # Start long decodes on every sequence
    for number, seq in enumerate(sequences):
        await bench.submit(number, bench.attention(seq, 0, rng), label=f"decode of sequence {seq.sequence} over 800 tokens")
        await bench.submit(number, bench.attention(seq, 0, rng, start=100, end=700, qpos0=699), label=f"decode of sequence {seq.sequence} over [100, 700)")

    # Move blocks of the same sequences while they run, every fourth one with invalidate all
    moves = [Migration(bench, sequences[number % 3], block, 3, every=number % 4 == 3) for number, block in enumerate((5, 30, 43, 2, 40, 20, 11, 35))]
    queue = MigrationQueue(moves, 2)
    await queue.step()
    await service_until(bench, lambda: queue.done and not bench.open_jobs(), step=queue.step, what="the migrations under running jobs")
    for seq in sequences:
        await bench.submit(seq.sequence, bench.attention(seq, 0, rng), label=f"decode of sequence {seq.sequence} after the moves")
    await bench.wait()
    final_check(bench, queue.problems(), "migrations under running jobs")
    await env.finish()


@cocotb.test()
async def migration_target(dut):
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    writes = WritePortConfig(b_latency=16, b_latency_jitter=48)
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=streaming_read_config(), write_config=writes, enable=False)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(211)

    # Run a quarter of the context on builds that only report
    context = 1024 if targets_apply(bench.build) else 256
    seqs = []
    for number in range(8):
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, context, rng)
        seqs.append(seq)
    queries = [bench.query(rng, 0, 1) for _ in seqs]

    # Run without, then with migration
    plain, plain_figures, _, _ = await decode_run(bench, seqs, queries, "without migration")
    blocks = len(seqs[0].entries)
    moves = [Migration(bench, seq, block, MIGRATION_RING) for block in range(3, blocks, MIGRATION_STRIDE) for seq in seqs]
    moved, figures, queue, late = await decode_run(bench, seqs, queries, "with migration", moves)

    label = f"decode D={config.head_dim} G=8 P=16, {context:,}-token contexts, 8 sequences on 2 rings"
    figure(bench.log, f"read port utilization without migration, {label}: r0 {100 * plain_figures[0]:.1f}%, r1 {100 * plain_figures[1]:.1f}%")
    figure(
        bench.log,
        f"read port utilization with one page in 16 migrated ({len(moves)} migrations on a third ring, {len(late)} finished after the last decode), "
        f"{label} (target 75%): r0 {100 * figures[0]:.1f}%, r1 {100 * figures[1]:.1f}%",
    )
    windows = [move.fence.window for move in moves]
    figure(bench.log, f"fence latency during the migration run: descriptor beat to record write {min(windows)} to {max(windows)} cycles, mean {np.mean(windows):.0f}")

    # Compare outputs and fences, and the figure on the default build only
    problems = same_outputs(bench, plain, moved, config) + queue.problems()
    if targets_apply(bench.build):
        for port, value in zip(("r0", "r1"), figures):
            if value < MIGRATION_TARGET:
                problems.append(f"{port} utilization {100 * value:.1f}% with migration, below the 75% target")
    else:
        bench.log.info("the 75%% target belongs to the default build, so this build's figure is reported only")
    final_check(bench, problems, "migration target")
    await env.finish()


@cocotb.test()
async def tail_page_migration(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(212)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    tail = bench.host.new_sequence(30, config)
    bench.host.fill_random(tail, 250, rng)
    others = [bench.host.new_sequence(number, config) for number in (31, 32)]
    for seq in others:
        bench.host.fill_random(seq, 300, rng)
        for step in range(3):
            await bench.submit(1, bench.attention(seq, 0, rng, start=step * 16), label=f"decode of sequence {seq.sequence} ({step})")

    # Append into the partial tail page
    steps = [await bench.submit(0, bench.appending(tail, 0, rng, 1), label=f"step {number} appending row {250 + number}") for number in range(3)]
    await service_until(bench, lambda: all(job.record for job in steps), what="the steps before the migration")

    # Hold the sequence back and migrate
    block = tail.length // tail.page
    old = tail.entries[block].page
    move = Migration(bench, tail, block, 2)
    await move.start()
    await service_until(bench, lambda: move.done, step=move.advance, what="the tail page migration")
    resumed = [await bench.submit(0, bench.appending(tail, 0, rng, 1 + number), label=f"step {3 + number} after the migration") for number in range(3)]
    final = await bench.submit(0, bench.attention(tail, 0, rng, qtok=2, start=230, end=tail.length, qpos0=tail.length - 2), label="read back the tail")
    await bench.wait()

    # Check the appends after the migration
    problems = move.problems()
    new_span = frame_span(bench, move.new)
    for job in resumed:
        appends = [txn for txn in bench.env.mem.w.log if txn.id == APPEND_WRITE_ID and txn.issue_cycle >= job.submitted]
        if not any(new_span[0] <= txn.addr < new_span[1] for txn in appends):
            problems.append(f"{job.label} wrote no row into the new frame {move.new}")
    if not kv_reads_of_frame(bench, move.new, after=final.submitted):
        problems.append(f"{final.label} never read the new frame")
    bench.log.info("tail block %d moved from frame %d to %d", block, old, move.new)
    final_check(bench, problems, "tail page migration")
    await env.finish()


@cocotb.test()
async def copy_after_appending_job(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(213)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    problems = []

    for number, held in enumerate(("new-row read", "append write response")):
        seq = bench.host.new_sequence(40 + number, config)
        bench.host.fill_random(seq, 40, rng)
        block = 2
        source = seq.entries[block].page

        # Delay an append, then copy its page
        descriptor = bench.appending(seq, 0, rng, 2)
        row_bytes = 2 * descriptor.new_rows * config.head_dim * 2
        delay = None
        if held == "new-row read":
            delay = env.mem.add_delay(descriptor.new_addr, row_bytes, SLOW_NEW_ROWS, write=False)
        else:
            env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
        append = await bench.submit(0, descriptor, label=f"append of rows 40 and 41 with a slow {held}")
        await bench.wait_dispatched(append)
        target = bench.host.pages.alloc()
        copy_descriptor = CopyDescriptor(tag=bench.host.take_tag(), src_page=source, dst_page=target, k_lines=plane_lines(seq), v_lines=plane_lines(seq))
        copy = await bench.submit(1, copy_descriptor, label=f"copy of the page placed after the append with a slow {held}")
        await env.cycles(SLOW_NEW_ROWS // 2)
        await bench.collect()
        if copy.record is not None:
            problems.append(f"{copy.label} completed while the {held} was held back")
        if delay is not None:
            env.mem.delays.remove(delay)
        env.mem.release_writes()
        await bench.wait()

        # Check the copy read order
        start, end = frame_span(bench, source)
        copy_reads = bench.reads_of(start, end - start, ids={COPY_READ_ID})
        appends = bench.append_writes(seq, 40, 2)
        if not appends or any(txn.done_cycle is None for txn in appends):
            problems.append(f"{append.label}: append writes missing or without a response")
        elif not copy_reads:
            problems.append(f"{copy.label}: no copy read of frame {source}")
        elif min(txn.issue_cycle for txn in copy_reads) <= max(txn.done_cycle for txn in appends):
            problems.append(f"{copy.label} read the source at cycle {min(txn.issue_cycle for txn in copy_reads)}, before the last append response at {max(txn.done_cycle for txn in appends)}")

        # Take the copy into use
        seq.entries[block].page = target
        bench.host.write_entry(seq, block)
        invalidation = await bench.submit(1, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence}")
        await service_until(bench, lambda: invalidation.record is not None, what="the invalidation record")
        check = FenceCheck(bench, invalidation)
        poison_frame(bench, source)
        await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read of sequence {seq.sequence} from the copy")
        await bench.wait()
        problems += check.problems + check.check_frames(bench, [source])
    final_check(bench, problems, "copy after an appending job")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_migration(config, case):
    run_cocotb("test_migration", config, testcase=case)
