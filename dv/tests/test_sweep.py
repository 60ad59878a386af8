"""Top-level selection on the parameter sweep builds, bit-identical to the default build."""

import fcntl
import hashlib
import json
import os

import cocotb
import numpy as np
import pytest
from sk_model import compress_page

from sk_tb.axi_mem import ReadPortConfig
from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import LINE_BYTES, CopyDescriptor, InvalidateDescriptor, PageFormat, SlotConfig, Status, frame_shift_for
from sk_tb.runner import DEFAULT_BUILD, SWEEP_BUILDS, build, build_root, log, run_cocotb

SEED = 7

# Keep memory latency short, because every build must be simulated within the sweep's run time
SWEEP_LATENCY = 24
SWEEP_JITTER = 32
DECODE_SHAPES = ((64, 16, 70), (128, 32, 75), (256, 64, 80))
WIDEST = SlotConfig(head_dim=256, page=64)


def job_digest(bench, job):
    """Hash of a job's status, masked rows, outputs and LSE."""
    descriptor = job.descriptor
    config = bench.host.slots[descriptor.slot]
    rows = config.group * descriptor.qtok
    out, lse = bench.host.job_outputs(descriptor, rows, config.head_dim)
    hasher = hashlib.sha256()
    hasher.update(f"{job.record.status}:{job.record.masked_rows}:".encode())
    hasher.update(out.tobytes() + lse.tobytes())
    return hasher.hexdigest()


async def migrate_under_load(bench, seq, block):
    """Copy a block to a new frame, remap and invalidate it while decode jobs of the sequence run."""
    host = bench.host
    old = seq.entries[block].page
    new = host.pages.alloc()
    lines = seq.config.plane_bytes() // LINE_BYTES
    copy = await bench.submit(2, CopyDescriptor(host.take_tag(), old, new, lines, lines), label=f"copy of block {block} to frame {new}")
    await bench.wait(jobs=[copy])
    seq.entries[block].page = new
    host.write_entry(seq, block)
    fence = await bench.submit(3, InvalidateDescriptor(host.take_tag(), seq.sequence), label=f"invalidate sequence {seq.sequence}")
    await bench.wait(jobs=[fence])

    # Fence the old frame from the record's write response on
    record_address = host.cring_base + 32 * fence.record.slot_index
    writes = [txn for txn in bench.env.mem.w.log if txn.addr == record_address and txn.done_cycle is not None]
    since = max(txn.done_cycle for txn in writes) if writes else bench.env.cycle
    bench.env.mem.free_range(host.pages.frame_address(old), 1 << host.pages.frame_shift, since, f"frame {old}")
    bench.poison_frame(old)
    return [copy, fence]


@cocotb.test()
async def sweep_selection(dut):
    env = await TopEnv(dut, read_config=ReadPortConfig(latency=SWEEP_LATENCY, latency_jitter=SWEEP_JITTER, rvalid_gap=0.05)).start()
    bench = Bench(env, name="sweep", frame_shift=frame_shift_for([WIDEST]))
    await bench.setup()
    host = bench.host
    max_dim = bench.build.max_head_dim
    rng = np.random.default_rng(SEED)
    measured = []

    # Program every slot, also those whose head dimension this build refuses
    decode_slots = {}
    for slot, (head_dim, page, _) in enumerate(DECODE_SHAPES):
        decode_slots[head_dim] = slot
        await bench.program_slot(slot, SlotConfig(head_dim=head_dim, group=8, page=page))
    await bench.program_slot(3, SlotConfig(head_dim=64, group=2, page=32, causal=True))
    await bench.program_slot(4, SlotConfig(head_dim=64, group=2, page=16, causal=True, window=40))
    await bench.program_slot(5, SlotConfig(head_dim=64, group=4, page=16, fp8=True, k_scale=0.25, v_scale=0.125))
    await bench.program_slot(6, SlotConfig(head_dim=64, group=2, page=64))
    await bench.program_slot(7, SlotConfig(head_dim=64, group=4, page=16))

    # Decode at each head dimension, with data drawn for every one so that the draws match on every build
    for slot, (head_dim, page, tokens) in enumerate(DECODE_SHAPES):
        seq = host.new_sequence(10 + slot, host.slots[slot])
        host.fill_random(seq, tokens, rng)
        descriptor = bench.attention(seq, slot, rng)
        if head_dim <= max_dim:
            measured.append(await bench.submit(slot % 4, descriptor, label=f"decode D={head_dim} P={page} over {tokens} tokens"))
        else:
            log(f"decode D={head_dim} is above MAX_HEAD_DIM={max_dim}, not run on this build")

    # Prefill with causal and window masks, each with its own new rows
    chunk = host.new_sequence(20, host.slots[3])
    host.fill_random(chunk, 50, rng)
    measured.append(await bench.submit(0, bench.appending(chunk, 3, rng, 6), label="causal prefill of 6 tokens with new rows, G=2 P=32"))
    window = host.new_sequence(21, host.slots[4])
    host.fill_random(window, 60, rng)
    measured.append(await bench.submit(1, bench.appending(window, 4, rng, 5), label="windowed causal prefill of 5 tokens with new rows, G=2 P=16"))

    # Decode steps that append one row each
    steps = host.new_sequence(22, host.slots[7])
    host.fill_random(steps, 47, rng)
    for number in range(3):
        measured.append(await bench.submit(2, bench.appending(steps, 7, rng, 1), label=f"decode step {number} appending one row, G=4"))

    # FP8 pages, read and appended
    fp8 = host.new_sequence(23, host.slots[5])
    host.fill_random(fp8, 40, rng)
    measured.append(await bench.submit(3, bench.attention(fp8, 5, rng, qtok=3), label="FP8 decode over 40 tokens"))
    measured.append(await bench.submit(3, bench.appending(fp8, 5, rng, 2), label="FP8 step appending two rows"))

    # Compressed pages, over the whole range and over a partial one
    packed = host.new_sequence(24, host.slots[6])
    host.fill_random(packed, 150, rng)
    for block in (0, 1):
        k_plane = host.read_plane(packed, block, 0).ravel()
        v_plane = host.read_plane(packed, block, 1).ravel()
        result_format, k_data, v_data = compress_page(k_plane, v_plane)
        assert result_format == PageFormat.COMPRESSED, f"block {block} does not compress"
        host.set_compressed(packed, block, k_data, v_data)
    measured.append(await bench.submit(0, bench.attention(packed, 6, rng), label="decode over two compressed pages and a raw one"))
    measured.append(await bench.submit(1, bench.attention(packed, 6, rng, start=37, end=140, qpos0=139), label="partial range over compressed pages"))
    await bench.wait()

    # Invalidation under load: decode jobs on rings 0 and 1 while block 3 moves
    loaded = host.new_sequence(25, host.slots[0])
    host.fill_random(loaded, 100, rng)
    running = [await bench.submit(number % 2, bench.attention(loaded, 0, rng, start=8 * number), label=f"decode under migration {number}") for number in range(6)]
    commands = await migrate_under_load(bench, loaded, 3)
    running += [await bench.submit(number % 2, bench.attention(loaded, 0, rng, start=8 * number), label=f"decode after migration {number}") for number in range(2)]
    measured += running
    await bench.wait()
    bench.check()

    # Write the digests for the comparison between builds
    digests = {job.label: job_digest(bench, job) for job in measured}
    for job in commands:
        assert job.record.status == Status.SUCCESS, f"{job.label}: {job.record.status_name}"
    path = cocotb.plusargs.get("sk_sweep_out")
    if path:
        with open(path, "w") as handle:
            json.dump({"build": cocotb.plusargs.get("sk_build", "unknown"), "jobs": digests}, handle, indent=1, sort_keys=True)
    bench.log.info("%d job digests written", len(digests))
    await env.finish()


def sweep_dir():
    folder = build_root().parent / "sweep"
    folder.mkdir(parents=True, exist_ok=True)
    return folder


def selection_digests(config):
    path = sweep_dir() / f"{config.name}.json"
    path.unlink(missing_ok=True)
    run_cocotb("test_sweep", config, testcase="sweep_selection", seed=SEED, plusargs=[f"+sk_sweep_out={path}"])
    return json.loads(path.read_text())["jobs"]


def default_digests():
    """Digests of the default build, run once for every sweep point while the build is unchanged."""
    folder = build(DEFAULT_BUILD)
    stamp = (folder / "sk_build.stamp").read_text()
    path = sweep_dir() / "reference.json"
    with open(sweep_dir() / ".lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        if path.is_file():
            saved = json.loads(path.read_text())
            if saved.get("stamp") == stamp:
                return saved["jobs"]
        jobs = selection_digests(DEFAULT_BUILD)
        path.write_text(json.dumps({"stamp": stamp, "jobs": jobs}, indent=1, sort_keys=True))
        return jobs


def compare_with_default(config):
    # Build the point before waiting for the default build's digests, so that both can build at once
    build(config)
    reference = default_digests()
    digests = selection_digests(config)
    log(f"{config.name}: {len(digests)} jobs against {len(reference)} on the default build")
    missing = sorted(set(reference) - set(digests))
    differing = sorted(label for label in digests if digests[label] != reference.get(label))
    for label in missing:
        log(f"{config.name}: {label} not run, which the build's MAX_HEAD_DIM explains only for a decode above it")
    allowed = {label for label in missing if label.startswith("decode D=") and int(label.split("D=")[1].split()[0]) > config.max_head_dim}
    assert not differing, f"{config.name}: outputs differ from the default build for {differing}"
    assert set(missing) == allowed, f"{config.name}: jobs missing from the run: {sorted(set(missing) - allowed)}"


# Collect the sweep only when asked, because it builds every point and runs outside CI
if os.environ.get("SK_SWEEP") == "1":

    @pytest.mark.sim
    @pytest.mark.sweep
    @pytest.mark.parametrize("config", SWEEP_BUILDS, ids=[config.name for config in SWEEP_BUILDS])
    def test_sweep(config):
        compare_with_default(config)
