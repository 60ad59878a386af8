"""Queue manager smoke tests, expected values from the register map and unit protocols."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from ctrl_env import (
    CMD_DESC,
    COUNTERS,
    CRING_BASE_HI,
    CRING_BASE_LO,
    CRING_TAIL,
    CTRL,
    ERR_INFO,
    ERR_TAG,
    EV_APPEND_DONE,
    EV_COPY_DONE,
    EV_ERROR,
    EV_OUTPUT_DONE,
    FP32_ONE,
    IRQ_COMPLETION,
    IRQ_ENABLE,
    IRQ_ERROR,
    IRQ_STATUS,
    OP_COPY,
    OP_INVAL_SEQ,
    ST_ABORTED,
    ST_BAD_DESC,
    ST_BUS,
    ST_DECODE,
    ST_STALE_SLOT,
    ST_SUCCESS,
    Apb,
    Commands,
    DescMemory,
    Events,
    RecordMemory,
    Store,
    attention_desc,
    f32_bits,
    ring_reg,
    slot_cfg_word,
    slot_reg,
    start,
    wait_for,
)

CRING_BASE = 0x8000_0000_0010_0000
RING_BASE = [0x10000, 0x20000, 0x30000, 0x40000]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.apb = Apb(dut)
        self.mem = DescMemory(dut)
        self.records = RecordMemory(dut)
        self.events = Events(dut)
        self.store = Store(dut)
        self.commands = Commands(dut)
        self.tail = [0, 0, 0, 0]

    async def setup(self, weights=(1, 1, 1, 1)):
        apb = self.apb
        await apb.write(CRING_BASE_LO, CRING_BASE & 0xFFFFFFFF)
        await apb.write(CRING_BASE_HI, CRING_BASE >> 32)
        for queue in range(4):
            await apb.write(ring_reg(queue, "BASE_LO"), RING_BASE[queue])
            await apb.write(ring_reg(queue, "WEIGHT"), weights[queue])
        await apb.write(IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR | 0xF0)

        # Slot 0: BF16, head dimension 128, group 8, 16-token pages
        await apb.write(slot_reg(0, "CFG"), slot_cfg_word(head_dim=1, group=8, page=0))
        await apb.write(slot_reg(0, "SCORE_SCALE"), f32_bits(0.125))
        await apb.write(slot_reg(0, "COMMIT"), 1)

        # Slot 1: FP8, head dimension 64, group 4, 32-token pages, causal, window 32
        await apb.write(slot_reg(1, "CFG"), slot_cfg_word(head_dim=0, group=4, page=1, fp8=1, causal=1))
        await apb.write(slot_reg(1, "WINDOW"), 32)
        await apb.write(slot_reg(1, "SCORE_SCALE"), f32_bits(0.125))
        await apb.write(slot_reg(1, "K_SCALE"), f32_bits(3.0))
        await apb.write(slot_reg(1, "V_SCALE"), f32_bits(0.5))
        await apb.write(slot_reg(1, "K_INV_SCALE"), f32_bits(1.0 / 3.0))
        await apb.write(slot_reg(1, "V_INV_SCALE"), f32_bits(2.0))
        await apb.write(slot_reg(1, "COMMIT"), 1)
        await apb.write(CTRL, 1)
        self.dut._log.info("engine configured and enabled")

    async def post(self, queue, descriptors, layout=None):
        """Write descriptors at the ring tail and ring the doorbell."""
        for fields in descriptors:
            addr = RING_BASE[queue] + 64 * self.tail[queue]
            if layout is None:
                self.mem.put(addr, fields)
            else:
                self.mem.put(addr, fields, layout)
            self.tail[queue] = (self.tail[queue] + 1) % 16
        await self.apb.write(ring_reg(queue, "TAIL"), self.tail[queue])

    def record(self, tag):
        matches = [record for record in self.records.records if record["tag"] == tag]
        assert len(matches) <= 1, f"tag 0x{tag:x} completed {len(matches)} times"
        return matches[0] if matches else None

    async def wait_record(self, tag, limit=2000):
        await wait_for(self.dut, lambda: self.record(tag) is not None, limit, f"record of tag 0x{tag:x}")
        return self.record(tag)

    async def wait_dispatch(self, count, limit=2000):
        await wait_for(self.dut, lambda: len(self.store.jobs) >= count, limit, f"{count} attention dispatches")
        return self.store.jobs[count - 1]

    def check_addresses(self):
        for index, record in enumerate(self.records.records):
            expected = CRING_BASE + 32 * (index % 16)
            assert record["addr"] == expected, f"record {index} at 0x{record['addr']:x}, expected 0x{expected:x}"


def f32_product(a, b):
    return int(np.array([np.float32(a) * np.float32(b)], dtype=np.float32).view(np.uint32)[0])


@cocotb.test()
async def weighted_round_robin(dut):
    """Two rings with weights 2 and 1 share the invalidation port 2:1 while both have work."""
    await start(dut, seed=3)
    bench = Bench(dut)
    await bench.setup(weights=(2, 1, 1, 1))
    commands = bench.commands
    commands.inval_accept = False

    count = 6
    await bench.post(0, [dict(opcode=OP_INVAL_SEQ, tag=0x000 + i, seq_id=100 + i) for i in range(count)])
    await bench.post(1, [dict(opcode=OP_INVAL_SEQ, tag=0x100 + i, seq_id=200 + i) for i in range(count)])

    # Let one invalidation through at a time, with both rings holding a checked head
    for taken in range(2 * count):
        await wait_for(dut, lambda: int(dut.inval_req_valid.value) == 1, 2000, "an invalidation request")
        for _ in range(80):
            await FallingEdge(dut.clk)
        commands.inval_accept = True
        await wait_for(dut, lambda: len(commands.invals) > taken, 200, "invalidation handshake")
        commands.inval_accept = False

    order = ["A" if inval["seq"] < 200 else "B" for inval in commands.invals]
    dut._log.info("invalidation order %s", "".join(order))
    first = "".join(order[: 3 * (count // 2)])
    assert first.count("A") == count and first.count("B") == count // 2, f"shares in {first}"
    assert "AAA" not in first and "BB" not in first, f"streaks longer than the weights in {first}"
    assert len(order) == 2 * count

    # Every invalidation completes with its ring, index and tag
    for queue, base in ((0, 0x000), (1, 0x100)):
        for index in range(count):
            record = await bench.wait_record(base + index)
            assert record["status"] == ST_SUCCESS and record["queue"] == queue and record["ring_index"] == index, record
            inval = [item for item in commands.invals if item["seq"] == (100 if queue == 0 else 200) + index][0]
            assert inval["all"] == 0
    bench.check_addresses()
    assert await bench.apb.read(ring_reg(0, "HEAD")) == count
    assert await bench.apb.read(ring_reg(1, "HEAD")) == count
    assert await bench.apb.read(CRING_TAIL) == 2 * count
    assert await bench.apb.read(COUNTERS["JOBS_DONE"]) == 2 * count
    dut._log.info("%d records written at consecutive ring slots", 2 * count)


@cocotb.test()
async def validation_dispatch_and_records(dut):
    """Rejected descriptors complete at once; attention and copy jobs complete after their events."""
    await start(dut, seed=5)
    bench = Bench(dut)
    await bench.setup()
    events = bench.events

    descriptors = [
        attention_desc(tag=0x200, generation=0),
        attention_desc(tag=0x201, qtok=0),
        dict(attention_desc(tag=0x202), opcode=9),
        attention_desc(tag=0x203, q_addr=0x4000_0010),
        attention_desc(tag=0x204, qtok=9),
        attention_desc(tag=0x205, new_rows=2, qpos0=63),
        attention_desc(tag=0x206, token_start=32, token_end=16),
    ]
    expected_status = [ST_STALE_SLOT, ST_BAD_DESC, ST_BAD_DESC, ST_BAD_DESC, ST_BAD_DESC, ST_BAD_DESC, ST_BAD_DESC]
    await bench.post(0, descriptors)
    for index, status in enumerate(expected_status):
        record = await bench.wait_record(0x200 + index)
        assert record["status"] == status, f"tag 0x{0x200 + index:x} status {record['status']}, expected {status}"
        assert record["queue"] == 0 and record["ring_index"] == index
    assert not bench.store.jobs, "a rejected descriptor was dispatched"
    dut._log.info("stale slot and bad descriptors completed with their statuses")

    # BF16 attention
    good = attention_desc(tag=0x210, qtok=2, token_start=16, token_end=80, qpos0=78)
    await bench.post(0, [good])
    ctx, job = await bench.wait_dispatch(1)
    expected_job = dict(
        tag=0x210,
        seq_id=good["seq_id"],
        layer=good["layer"],
        kv_head=good["kv_head"],
        token_start=16,
        token_end=80,
        qpos0=78,
        qtok=2,
        rows=16,
        group=8,
        new_rows=0,
        q_addr=good["q_addr"],
        out_addr=good["out_addr"],
        lse_addr=good["lse_addr"],
        bt_addr=good["bt_addr"],
        new_addr=good["new_addr"],
        head_dim=1,
        page=0,
        fp8=0,
        causal=0,
        window=0,
        score_c=f32_bits(0.125),
        v_scale=FP32_ONE,
        k_inv_scale=FP32_ONE,
        v_inv_scale=FP32_ONE,
    )
    for name, value in expected_job.items():
        assert job[name] == value, f"BF16 job {name} 0x{job[name]:x}, expected 0x{value:x}"
    dut._log.info("BF16 attention dispatched to context %d as job %d", ctx, job["job"])
    for _ in range(30):
        await FallingEdge(dut.clk)
    assert bench.record(0x210) is None, "record before the output event"
    bench.store.release(ctx)
    events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0x5)
    record = await bench.wait_record(0x210)
    assert record["status"] == ST_SUCCESS and record["masked_rows"] == 0x5 and record["ring_index"] == 7, record
    assert record["cycles"] >= 30, f"cycles {record['cycles']}"
    dut._log.info("BF16 attention record written after EV_OUTPUT_DONE (%d cycles)", record["cycles"])

    # FP8 attention with a new row, then a copy that must wait for the append
    fp8 = attention_desc(tag=0x220, slot=1, qtok=3, new_rows=1, token_start=0, token_end=64, qpos0=40)
    copy_bad = dict(opcode=OP_COPY, tag=0x221, generation=0, src_page=5, dst_page=6, k_lines=65, v_lines=1)
    copy_good = dict(opcode=OP_COPY, tag=0x222, generation=0, src_page=5, dst_page=6, k_lines=64, v_lines=10)
    await bench.post(0, [fp8])
    await bench.post(0, [copy_bad, copy_good], layout=CMD_DESC)
    ctx, job = await bench.wait_dispatch(2)
    assert job["tag"] == 0x220 and job["rows"] == 12 and job["group"] == 4 and job["new_rows"] == 1
    assert job["head_dim"] == 0 and job["page"] == 1 and job["fp8"] == 1 and job["causal"] == 1 and job["window"] == 32
    assert job["score_c"] == f32_product(0.125, 3.0), f"FP8 score_c 0x{job['score_c']:08x}"
    assert job["v_scale"] == f32_bits(0.5) and job["k_inv_scale"] == f32_bits(1.0 / 3.0) and job["v_inv_scale"] == f32_bits(2.0)
    dut._log.info("FP8 attention dispatched with score_c 0x%08x", job["score_c"])

    record = await bench.wait_record(0x221)
    assert record["status"] == ST_BAD_DESC, "copy longer than half a frame accepted"
    bench.store.release(ctx)
    events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert bench.record(0x220) is None, "attention record written before EV_APPEND_DONE"
    assert not bench.commands.cmds, "copy dispatched while an append was pending"
    events.send("append", job["job"], EV_APPEND_DONE)
    record = await bench.wait_record(0x220)
    assert record["status"] == ST_SUCCESS
    dut._log.info("attention with a new row completed after both events")

    await wait_for(dut, lambda: len(bench.commands.cmds) == 1, 500, "the copy command")
    cmd = bench.commands.cmds[0]
    assert (cmd["compress"], cmd["src_page"], cmd["dst_page"], cmd["k_lines"], cmd["v_lines"]) == (0, 5, 6, 64, 10), cmd
    events.send("append", cmd["job"], EV_COPY_DONE, ST_SUCCESS, 0 | (64 << 4) | (10 << 16))
    record = await bench.wait_record(0x222)
    assert record["status"] == ST_SUCCESS and record["k_lines"] == 64 and record["v_lines"] == 10 and record["result_format"] == 0
    dut._log.info("copy dispatched after the append and completed")

    # Completion ring, interrupts, error information and counters
    bench.check_addresses()
    total = len(bench.records.records)
    failed = [record for record in bench.records.records if record["status"] != ST_SUCCESS]
    assert total == 11 and len(failed) == 8
    assert await bench.apb.read(CRING_TAIL) == total
    assert await bench.apb.read(COUNTERS["JOBS_DONE"]) == total
    assert await bench.apb.read(COUNTERS["JOBS_FAILED"]) == len(failed)
    assert await bench.apb.read(ERR_TAG) == failed[-1]["tag"] | (failed[-1]["ring_index"] << 16)
    assert (await bench.apb.read(ERR_INFO)) & 0xFF == failed[-1]["status"]
    assert (await bench.apb.read(IRQ_STATUS)) & 0x3 == 0x3
    assert int(dut.irq.value) == 1
    dut._log.info("%d records, %d failed, ERR_TAG 0x%x", total, len(failed), failed[-1]["tag"])


@cocotb.test()
async def error_kill_abort_drain(dut):
    """First error wins and kills the context; abort and drain of a ring complete every descriptor."""
    await start(dut, seed=7)
    bench = Bench(dut)
    await bench.setup()
    events = bench.events
    apb = bench.apb

    # An error kills the context and the first status is kept
    await bench.post(0, [attention_desc(tag=0x300)])
    ctx, job = await bench.wait_dispatch(1)
    events.send("fetch", job["job"], EV_ERROR, ST_BUS)
    await wait_for(dut, lambda: (int(dut.dispatch_kill.value) >> ctx) & 1 == 1, 50, "kill of the context")
    events.send("decoder0", job["job"], EV_ERROR, ST_DECODE)
    bench.store.release(ctx)
    events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    record = await bench.wait_record(0x300)
    assert record["status"] == ST_BUS, f"status {record['status']}, expected the first error"
    await wait_for(dut, lambda: int(dut.dispatch_kill.value) == 0, 50, "kill to drop")
    dut._log.info("EV_ERROR killed context %d and the record kept ST_BUS", ctx)

    # Abort ring 1 with two running jobs, one waiting head and one more announced
    await bench.post(1, [attention_desc(tag=0x310 + i, seq_id=20 + i) for i in range(4)])
    await bench.wait_dispatch(3)
    running = bench.store.jobs[1:3]
    for _ in range(60):
        await FallingEdge(dut.clk)
    await apb.write(ring_reg(1, "CTRL"), 0x4)
    await wait_for(dut, lambda: int(dut.dispatch_kill.value) == 0b11, 50, "kill of both contexts")
    for tag in (0x312, 0x313):
        record = await bench.wait_record(tag)
        assert record["status"] == ST_ABORTED, f"tag 0x{tag:x} status {record['status']}"
    assert (await apb.read(ring_reg(1, "STATUS"))) & 0x4, "ABORTING not shown while jobs run"

    # Run descriptors announced after the abort while the aborted jobs still run
    await bench.post(1, [dict(opcode=OP_INVAL_SEQ, tag=0x314 + i, seq_id=30 + i) for i in range(2)])
    for tag in (0x314, 0x315):
        record = await bench.wait_record(tag)
        assert record["status"] == ST_SUCCESS, f"tag 0x{tag:x} announced after the abort, status {record['status']}"
    assert (await apb.read(ring_reg(1, "STATUS"))) & 0x4, "ABORTING cleared while aborted jobs run"
    for ctx, job in running:
        bench.store.release(ctx)
        events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    for tag in (0x310, 0x311):
        record = await bench.wait_record(tag)
        assert record["status"] == ST_ABORTED, f"running tag 0x{tag:x} status {record['status']}"
    await wait_for(dut, lambda: int(dut.dispatch_kill.value) == 0, 50, "kill to drop")
    assert await apb.read(ring_reg(1, "STATUS")) == 0x8, "ABORTING not cleared after the aborted jobs"
    assert await apb.read(ring_reg(1, "HEAD")) == 6
    assert len(bench.store.jobs) == 3, "an aborted descriptor was dispatched"
    dut._log.info("abort completed two running jobs and two descriptors with ST_ABORTED, and ran two later ones")

    # Drain ring 2 while a job runs
    await apb.write(IRQ_STATUS, 0xFF)
    await bench.post(2, [attention_desc(tag=0x320)])
    ctx, job = await bench.wait_dispatch(4)
    await apb.write(ring_reg(2, "CTRL"), 0x2)
    assert await apb.read(ring_reg(2, "CTRL")) == 0x2, "DRAIN not shown while the job runs"
    bench.store.release(ctx)
    events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    await bench.wait_record(0x320)
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert await apb.read(ring_reg(2, "CTRL")) == 0x1, "ring not paused after its drain"
    assert (await apb.read(IRQ_STATUS)) & (1 << 6), "DRAINED not raised for ring 2"

    # A paused ring holds new work
    await bench.post(2, [attention_desc(tag=0x321)])
    for _ in range(200):
        await FallingEdge(dut.clk)
    assert len(bench.store.jobs) == 4 and bench.record(0x321) is None, "paused ring dispatched"
    await apb.write(ring_reg(2, "CTRL"), 0)
    await bench.wait_dispatch(5)
    dut._log.info("drain paused ring 2 after its job and raised DRAINED")


@cocotb.test()
async def abort_with_drain_waiting_on_paused_ring(dut):
    """A drain requested on a paused ring waits for PAUSE to clear, even after an abort has
    completed every descriptor up to its tail, then pauses the ring again."""
    await start(dut, seed=13)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    drained = 1 << (4 + 3)

    # Announce three descriptors on paused ring 3 and request a drain
    await apb.write(ring_reg(3, "CTRL"), 0x1)
    await bench.post(3, [attention_desc(tag=0x360 + i, seq_id=40 + i) for i in range(3)])
    await apb.write(ring_reg(3, "CTRL"), 0x3)
    for _ in range(50):
        await FallingEdge(dut.clk)

    # Abort the ring with the drain waiting, then announce one more
    await apb.write(ring_reg(3, "CTRL"), 0x5)
    await bench.post(3, [attention_desc(tag=0x363, seq_id=43)])
    for tag in (0x360, 0x361, 0x362):
        record = await bench.wait_record(tag)
        assert record["status"] == ST_ABORTED, f"tag 0x{tag:x} status {record['status']}"
    dut._log.info("abort completed the three descriptors on the paused ring")

    # Hold the drain while PAUSE stays set
    for _ in range(6):
        for _ in range(50):
            await FallingEdge(dut.clk)
        assert not (await apb.read(IRQ_STATUS)) & drained, "DRAINED raised while PAUSE was set"
        status = await apb.read(ring_reg(3, "STATUS"))
        assert status == 0x3, f"ring 3 STATUS 0x{status:x} with the drain waiting, expected PAUSED and DRAINING"
    dut._log.info("drain still waiting 300 cycles after the abort")

    # Clear PAUSE and let the drain end
    await apb.write(ring_reg(3, "CTRL"), 0)
    for _ in range(50):
        await FallingEdge(dut.clk)
    assert (await apb.read(IRQ_STATUS)) & drained, "DRAINED not raised after PAUSE was cleared"
    status = await apb.read(ring_reg(3, "STATUS"))
    assert status == 0x1, f"ring 3 STATUS 0x{status:x} after the drain, expected PAUSED only"
    assert await apb.read(ring_reg(3, "CTRL")) == 0x1, "PAUSE not set again by the drain"

    # The descriptor announced after the abort stays held
    for _ in range(200):
        await FallingEdge(dut.clk)
    assert not bench.store.jobs and bench.record(0x363) is None, "descriptor after the abort left the paused ring"
    dut._log.info("drain ended after PAUSE cleared and held the later descriptor")


@cocotb.test()
async def idle_and_job_kill(dut):
    """STATUS.IDLE waits for the read and write ports, and a killed job stays marked by id after
    its context is released, until its record is written."""
    await start(dut, seed=9)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    status = 0x00C

    # IDLE follows each port
    assert await apb.read(status) == 1, "STATUS.IDLE low with nothing to do"
    for name in ("stat_read_idle", "stat_write_idle"):
        getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert await apb.read(status) == 0, f"STATUS.IDLE set while {name} is low"
        getattr(dut, name).value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert await apb.read(status) == 1, f"STATUS.IDLE low after {name} rose"
    dut._log.info("STATUS.IDLE follows the read and write ports")

    # A killed job stays marked after its release
    await bench.post(0, [attention_desc(tag=0x340)])
    ctx, job = await bench.wait_dispatch(1)
    dut.stat_write_idle.value = 0
    bench.events.send("fetch", job["job"], EV_ERROR, ST_BUS)
    await wait_for(dut, lambda: (int(dut.dispatch_job_kill.value) >> job["job"]) & 1, 50, "job kill")
    bench.store.release(ctx)
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert (int(dut.dispatch_job_kill.value) >> job["job"]) & 1, "job kill dropped at the release"
    bench.events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    record = await bench.wait_record(0x340)
    assert record["status"] == ST_BUS, f"status {record['status']}"
    await wait_for(dut, lambda: int(dut.dispatch_job_kill.value) == 0, 50, "job kill to drop")
    assert await apb.read(status) == 0, "STATUS.IDLE set while a write is in flight"
    dut.stat_write_idle.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    assert await apb.read(status) == 1, "STATUS.IDLE low after the last write returned"
    dut._log.info("job kill held from the error to the record")


@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic on four rings: every descriptor completes once, hazards and the copy rule hold."""
    import random

    await start(dut, seed=11)
    rng = random.Random(11)
    bench = Bench(dut)
    weights = tuple(rng.randint(0, 3) for _ in range(4))
    await bench.setup(weights=weights)
    events = bench.events
    store = bench.store
    commands = bench.commands
    dut._log.info("ring weights %s", weights)

    # Descriptors: attention on three shared keys, copies, invalidations and bad ones
    expected = {}
    attention_meta = {}
    per_ring = 15
    for queue in range(4):
        batch = []
        for index in range(per_ring):
            tag = (queue << 8) | index
            roll = rng.random()
            if roll < 0.65:
                new_rows = rng.choice([0, 0, 1, 3])
                seq = rng.randint(1, 3)
                fields = attention_desc(tag=tag, seq_id=seq, layer=0, kv_head=0, new_rows=new_rows, token_start=0, token_end=64, qpos0=60)
                attention_meta[tag] = (seq, new_rows)
                expected[tag] = ST_SUCCESS
            elif roll < 0.75:
                fields = dict(opcode=OP_COPY, tag=tag, src_page=queue, dst_page=index, k_lines=8, v_lines=8)
                expected[tag] = ST_SUCCESS
            elif roll < 0.88:
                fields = dict(opcode=OP_INVAL_SEQ, tag=tag, seq_id=rng.randint(1, 3))
                expected[tag] = ST_SUCCESS
            else:
                fields = attention_desc(tag=tag, qtok=0)
                expected[tag] = ST_BAD_DESC
            batch.append((fields, CMD_DESC if fields["opcode"] == OP_COPY else None))
        for fields, layout in batch:
            await bench.post(queue, [fields], layout=layout)

    # Stand-ins for the store, finalize, append engine and host
    append_sent = set()
    appends_needed = {}
    checked_dispatches = 0
    checked_cmds = 0
    violations = []

    async def finish_attention(ctx, job):
        job_id = job["job"]
        if job["new_rows"]:
            appends_needed[job["tag"]] = (job["seq_id"], job_id)
            delay = rng.randint(5, 120)
            for _ in range(delay):
                await FallingEdge(dut.clk)
            events.send("append", job_id, EV_APPEND_DONE)
            append_sent.add(job["tag"])
        for _ in range(rng.randint(10, 150)):
            await FallingEdge(dut.clk)
        store.release(ctx)
        events.send("finalize", job_id, EV_OUTPUT_DONE, ST_SUCCESS, 0)

    async def finish_copy(cmd):
        for _ in range(rng.randint(5, 60)):
            await FallingEdge(dut.clk)
        events.send("append", cmd["job"], EV_COPY_DONE, ST_SUCCESS, (8 << 4) | (8 << 16))

    async def host():
        consumed = 0
        while True:
            for _ in range(40):
                await FallingEdge(dut.clk)
            if len(bench.records.records) != consumed:
                consumed = len(bench.records.records)
                await bench.apb.write(0x20C, consumed % 16)

    cocotb.start_soon(host())
    total = len(expected)
    for _ in range(40000):
        await FallingEdge(dut.clk)

        # Check each new attention dispatch against appends still pending on its key
        while checked_dispatches < len(store.jobs):
            ctx, job = store.jobs[checked_dispatches]
            checked_dispatches += 1
            for tag, (seq, _) in appends_needed.items():
                if seq == job["seq_id"] and tag not in append_sent:
                    violations.append(f"tag 0x{job['tag']:x} dispatched while tag 0x{tag:x} appends to sequence {seq}")
            cocotb.start_soon(finish_attention(ctx, job))

        # A copy never passes a pending append
        while checked_cmds < len(commands.cmds):
            cmd = commands.cmds[checked_cmds]
            checked_cmds += 1
            pending = [tag for tag in appends_needed if tag not in append_sent]
            if pending:
                violations.append(f"copy job {cmd['job']} dispatched with appends pending for {pending}")
            cocotb.start_soon(finish_copy(cmd))
        if len(bench.records.records) == total:
            break
    assert not violations, "\n".join(violations)
    assert len(bench.records.records) == total, f"{len(bench.records.records)} of {total} records written"

    for tag, status in expected.items():
        record = bench.record(tag)
        assert record is not None, f"tag 0x{tag:x} never completed"
        assert record["status"] == status, f"tag 0x{tag:x} status {record['status']}, expected {status}"
        assert record["queue"] == tag >> 8 and record["ring_index"] == tag & 0xFF, record
    bench.check_addresses()
    assert await bench.apb.read(CRING_TAIL) == total % 16
    assert await bench.apb.read(COUNTERS["JOBS_DONE"]) == total
    for queue in range(4):
        assert await bench.apb.read(ring_reg(queue, "HEAD")) == per_ring
    assert await bench.apb.read(0x00C) == 1, "STATUS.IDLE not set after the traffic"
    dut._log.info(
        "%d descriptors completed once each: %d attention dispatches, %d copies, %d invalidations",
        total,
        len(store.jobs),
        len(commands.cmds),
        len(commands.invals),
    )
