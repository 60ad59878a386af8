"""Counters, IDLE and interrupt registers after known traffic."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import Bench, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    IRQ_COMPLETION,
    IRQ_ERROR,
    REG_COUNTER_CLEAR,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_KV_BASE_LO,
    REG_STATUS,
    STATUS_IDLE,
    InvalidateDescriptor,
    SlotConfig,
    frame_shift_for,
)
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


@cocotb.test()
async def counters_after_traffic(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    rng = np.random.default_rng(141)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    start = {port.name: port.beats for port in env.mem.ports}
    cleared = await bench.host.counters()
    enabled_from = env.cycle

    # Known traffic: decodes, one bad descriptor and an invalidation
    seqs = [bench.host.new_sequence(number, config) for number in range(3)]
    for seq in seqs:
        bench.host.fill_random(seq, 400, rng)
        await bench.submit(seq.sequence, bench.attention(seq, 0, rng), label=f"decode of sequence {seq.sequence}")
        await bench.submit(seq.sequence, bench.attention(seq, 0, rng, start=16, end=300, qpos0=299), label=f"second decode of sequence {seq.sequence}")
    await bench.submit(3, raw_descriptor(0x33, bench.host.take_tag()), label="bad opcode")
    await bench.submit(3, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=1), label="invalidate sequence 1")
    await bench.wait()
    bench.check()
    await bench.host.wait_idle()
    counters = await bench.host.counters()
    enabled_cycles = env.cycle - enabled_from

    # Compare with what the memory saw
    for name, value in cleared.items():
        if name != "CYCLES":
            assert value == 0 or name.startswith("FENCE"), f"{name} reads {value} after COUNTER_CLEAR"
    expected = {
        "R0_BEATS": env.mem.r0.beats - start["r0"],
        "R1_BEATS": env.mem.r1.beats - start["r1"],
        "W_BEATS": env.mem.w.beats - start["w"],
        "JOBS_DONE": len(bench.jobs),
        "JOBS_FAILED": 1,
    }
    bench.log.info("counters %s, expected %s", counters, expected)
    for name, value in expected.items():
        assert counters[name] == value, f"{name} reads {counters[name]}, the bus saw {value}"
    assert 0 < counters["CYCLES"] <= enabled_cycles + 64, f"CYCLES {counters['CYCLES']} over {enabled_cycles} enabled cycles"
    assert counters["BTC_MISSES"] > 0 and counters["BTC_HITS"] + counters["BTC_MISSES"] >= 2 * 25, f"BTC counts {counters['BTC_HITS']} hits, {counters['BTC_MISSES']} misses"
    assert counters["FENCE_MAX"] >= counters["FENCE_LAST"], f"FENCE_MAX {counters['FENCE_MAX']} below FENCE_LAST {counters['FENCE_LAST']}"

    # CYCLES stops while ENABLE is clear, and COUNTER_CLEAR clears everything
    await env.apb.write(REG_CTRL, 0)
    first = await env.apb.read(0x300)
    await env.cycles(200)
    assert await env.apb.read(0x300) == first, "CYCLES counts with ENABLE clear"
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    after = await bench.host.counters()
    assert not any(after.values()), f"counters after COUNTER_CLEAR: {after}"
    await env.finish()


@cocotb.test()
async def status_and_interrupt_registers(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env)
    await bench.setup(irq_enable=0)
    rng = np.random.default_rng(142)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(9, config)
    bench.host.fill_random(seq, 100, rng)
    assert await env.apb.read(REG_STATUS) & STATUS_IDLE, "not IDLE before any job"

    # IDLE drops while a job runs; irq stays low while IRQ_ENABLE is 0
    job = await bench.submit(0, bench.attention(seq, 0, rng), label="decode with interrupts masked")
    busy_seen = False
    deadline = env.cycle + 40_000
    while not await env.apb.read(REG_IRQ_STATUS) & IRQ_COMPLETION:
        busy_seen |= not await env.apb.read(REG_STATUS) & STATUS_IDLE
        assert not int(dut.irq.value), "irq high with IRQ_ENABLE 0"
        assert env.cycle < deadline, "COMPLETION never set"
    assert busy_seen, "STATUS.IDLE never dropped while a job ran"
    await bench.host.collect()
    bench.sync()
    assert job.record is not None

    # W1C clears only the bits written; irq follows STATUS and ENABLE
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION)
    await env.cycles(2)
    assert int(dut.irq.value), "irq low with COMPLETION set and enabled"
    await env.apb.write(REG_IRQ_STATUS, IRQ_ERROR)
    assert await env.apb.read(REG_IRQ_STATUS) & IRQ_COMPLETION, "writing ERROR cleared COMPLETION"
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION)
    await env.cycles(2)
    assert not int(dut.irq.value), "irq high after COMPLETION was cleared"

    # Byte strobes on a RW register
    await env.apb.write(REG_KV_BASE_LO, 0x12345640)
    await env.apb.write(REG_KV_BASE_LO, 0xABCDEFC0, strobe=0b0100)
    value = await env.apb.read(REG_KV_BASE_LO)
    assert value == 0x12CD5640, f"KV_BASE_LO 0x{value:08x} after a one-byte write"
    await env.apb.write(REG_KV_BASE_LO, bench.host.pages.kv_base & 0xFFFFFFFF)
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_counters(config):
    run_cocotb("test_counters", config, seed=1)
