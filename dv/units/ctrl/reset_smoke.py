"""Register bank and queue manager reset tests, with resets of one clock edge."""

import cocotb
from cocotb.triggers import FallingEdge

from ctrl_env import (
    COUNTERS,
    CRING_TAIL,
    CTRL,
    EV_OUTPUT_DONE,
    STATUS,
    ST_SUCCESS,
    Apb,
    attention_desc,
    ring_reg,
    slot_reg,
    start,
)
from queue_smoke import Bench, idle_cycles


async def pulse_reset(dut, edges=1):
    """Hold rst_n low for exactly this many rising edges, changing it only at falling edges."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(edges):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut._log.info("rst_n low for %d rising edge(s)", edges)


@cocotb.test()
async def one_edge_reset_after_commit(dut):
    """A commit, three idle cycles and a reset of one edge return GENERATION to 0, and the
    next commit counts from there."""
    await start(dut, seed=31)
    apb = Apb(dut)

    # Commit slot 0
    await apb.write(slot_reg(0, "COMMIT"), 1)
    assert await apb.read(slot_reg(0, "GENERATION")) == 1
    await idle_cycles(dut, 3)

    # Reset for one edge and read back at once
    await pulse_reset(dut)
    assert await apb.read(slot_reg(0, "GENERATION")) == 0, "GENERATION kept across the reset"
    dut._log.info("GENERATION reads 0 after a reset of one edge")

    # Commit again, then reset right after the commit edge
    await apb.write(slot_reg(0, "COMMIT"), 1)
    await pulse_reset(dut)
    assert await apb.read(slot_reg(0, "GENERATION")) == 0
    await apb.write(slot_reg(0, "COMMIT"), 1)
    assert await apb.read(slot_reg(0, "GENERATION")) == 1
    dut._log.info("commits after the reset count from 0")


@cocotb.test()
async def one_edge_reset_in_mid_traffic(dut):
    """A reset of one edge while both contexts hold jobs and ring 0 has moved HEAD empties the
    table and the rings, and the engine then runs a job from ring slot 0."""
    await start(dut, seed=33)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    # Fill both contexts and leave descriptors waiting
    await bench.post(0, [attention_desc(tag=0x400 + index) for index in range(3)])
    await bench.post(1, [attention_desc(tag=0x410 + index) for index in range(2)])
    await bench.wait_dispatch(2)
    await idle_cycles(dut, 100)
    assert not bench.mem.pending and int(dut.desc_req_valid.value) == 0, "descriptor read in flight"
    assert int(dut.u_queue_mgr.in_use.value) != 0, "no job in the table before the reset"
    dut._log.info("two jobs dispatched, table 0b%s", format(int(dut.u_queue_mgr.in_use.value), "b"))

    # Reset the engine and the models of the attached units
    await pulse_reset(dut)
    bench.store.free = 0b11
    bench.store.jobs = []
    bench.finished = 0
    bench.tail = [0, 0, 0, 0]
    assert int(dut.u_queue_mgr.in_use.value) == 0, "table entry kept across the reset"
    assert await apb.read(STATUS) == 1, "STATUS.IDLE low after the reset"
    for queue in range(4):
        assert await apb.read(ring_reg(queue, "HEAD")) == 0
        assert await apb.read(ring_reg(queue, "TAIL")) == 0
    assert await apb.read(CRING_TAIL) == 0
    assert await apb.read(CTRL) == 0
    dut._log.info("rings, table and CTRL at their reset values")

    # Run one job after the reset
    await bench.setup()
    await bench.post(0, [attention_desc(tag=0x420)])
    ctx, job = await bench.wait_dispatch(1)
    assert job["tag"] == 0x420, f"dispatched tag 0x{job['tag']:x} after the reset"
    bench.store.release(ctx)
    bench.events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    record = await bench.wait_record(0x420)
    assert record["status"] == ST_SUCCESS and record["queue"] == 0 and record["ring_index"] == 0, record
    assert len(bench.records.records) == 1, "record of a job from before the reset"
    bench.check_addresses()
    assert await apb.read(COUNTERS["JOBS_DONE"]) == 1
    dut._log.info("job after the reset completed at ring slot 0")
