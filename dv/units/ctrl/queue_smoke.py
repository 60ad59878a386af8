"""Queue manager smoke tests, expected values from the register map and unit protocols."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from ctrl_env import (
    CMD_DESC,
    COUNTERS,
    CRING_BASE_HI,
    CRING_BASE_LO,
    CRING_HEAD,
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
    OP_ATTENTION,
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


# Read-ahead: descriptors each ring reads ahead of HEAD (DESC_AHEAD in the specification)
DESC_AHEAD = 3
RING_BYTES = 16 * 64


def ring_reads(bench, queue, base=None, size=RING_BYTES):
    """Ring indices of the descriptor reads of one ring, in request order."""
    base = RING_BASE[queue] if base is None else base
    return [(addr - base) // 64 for addr in bench.mem.requests if base <= addr < base + size]


def assert_read_once(bench, queue, expected, base=None, size=RING_BYTES):
    reads = ring_reads(bench, queue, base, size)
    assert reads == list(expected), f"ring {queue} read indices {reads}, expected {list(expected)}"


def release_done(bench):
    """Finish every attention dispatch not finished yet: free its context, once the store shows
    it taken, and send its output event."""
    finished = getattr(bench, "finished", 0)
    while finished < len(bench.store.jobs):
        ctx, job = bench.store.jobs[finished]
        if (bench.store.free >> ctx) & 1:
            break
        finished += 1
        bench.store.release(ctx)
        bench.events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    bench.finished = finished


async def release_all(bench, done, limit=3000):
    """Finish every attention dispatch as it comes, until done() holds."""
    for _ in range(limit):
        release_done(bench)
        if done():
            return
        await FallingEdge(bench.dut.clk)
    raise AssertionError(
        f"jobs did not finish: {len(bench.store.jobs)} dispatched, {len(bench.records.records)} records, "
        f"tags {[hex(record['tag']) for record in bench.records.records]}, reads {[hex(addr) for addr in bench.mem.requests]}"
    )


async def wait_drained(bench, queue, limit=40):
    """Poll IRQ_STATUS until DRAINED[queue] is set."""
    for _ in range(limit):
        if (await bench.apb.read(IRQ_STATUS)) & (1 << (4 + queue)):
            return
        await idle_cycles(bench.dut, 10)
    raise AssertionError(f"ring {queue} not DRAINED")


async def idle_cycles(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk)


@cocotb.test()
async def read_ahead_pause_and_enable(dut):
    """A paused ring reads DESC_AHEAD descriptors ahead and dispatches none; with CTRL.ENABLE clear
    nothing is read; HEAD moves only at dispatch and every descriptor is read once."""
    await start(dut, seed=21)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    # Paused ring: the read-ahead fills and stops
    await apb.write(ring_reg(0, "CTRL"), 0x1)
    await bench.post(0, [attention_desc(tag=0x500 + i, seq_id=50 + i) for i in range(6)])
    await idle_cycles(dut, 200)
    assert_read_once(bench, 0, range(DESC_AHEAD))
    assert not bench.store.jobs, "a paused ring dispatched"
    assert await apb.read(ring_reg(0, "HEAD")) == 0, "HEAD moved for descriptors read ahead"
    dut._log.info("paused ring read %d of 6 descriptors ahead and dispatched none", DESC_AHEAD)

    # CTRL.ENABLE clear: no dispatch from the unpaused ring and no read of another ring
    await apb.write(CTRL, 0)
    await apb.write(ring_reg(0, "CTRL"), 0)
    await bench.post(1, [attention_desc(tag=0x510 + i, seq_id=60 + i) for i in range(3)])
    await idle_cycles(dut, 200)
    assert not bench.store.jobs, "dispatch with CTRL.ENABLE clear"
    assert_read_once(bench, 0, range(DESC_AHEAD))
    assert_read_once(bench, 1, [])
    dut._log.info("CTRL.ENABLE clear held dispatch and reads")

    # Enable: both rings run in ring order, each descriptor read once
    await apb.write(CTRL, 1)
    await release_all(bench, lambda: len(bench.records.records) == 9)
    for queue, tags in ((0, range(0x500, 0x506)), (1, range(0x510, 0x513))):
        for index, tag in enumerate(tags):
            record = bench.record(tag)
            assert record["status"] == ST_SUCCESS and record["queue"] == queue and record["ring_index"] == index, record
        ring_order = [job["tag"] for _, job in bench.store.jobs if job["tag"] in tags]
        assert ring_order == list(tags), f"ring {queue} dispatched {ring_order}"
    assert_read_once(bench, 0, range(6))
    assert_read_once(bench, 1, range(3))
    assert await apb.read(ring_reg(0, "HEAD")) == 6 and await apb.read(ring_reg(1, "HEAD")) == 3
    dut._log.info("after enable both rings dispatched in ring order with one read per descriptor")


@cocotb.test()
async def read_ahead_abort(dut):
    """An abort completes every descriptor up to its tail exactly once as aborted, those read
    ahead and those read after the request, on a paused ring and with CTRL.ENABLE clear."""
    await start(dut, seed=23)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    # One running job, then four descriptors read ahead on the paused ring and two more not read
    await bench.post(2, [attention_desc(tag=0x600, seq_id=70)])
    await bench.wait_dispatch(1)
    await apb.write(ring_reg(2, "CTRL"), 0x1)
    await bench.post(2, [attention_desc(tag=0x601 + i, seq_id=71 + i) for i in range(6)])
    await idle_cycles(dut, 150)
    assert_read_once(bench, 2, range(1 + DESC_AHEAD))

    # Abort with the engine disabled: the rest is read for its tags and completed as aborted
    await apb.write(CTRL, 0)
    await apb.write(ring_reg(2, "CTRL"), 0x5)
    for tag in range(0x601, 0x607):
        record = await bench.wait_record(tag)
        assert record["status"] == ST_ABORTED and record["ring_index"] == tag - 0x600, record
    assert_read_once(bench, 2, range(7))
    assert len(bench.store.jobs) == 1, "an aborted descriptor was dispatched"
    release_done(bench)
    record = await bench.wait_record(0x600)
    assert record["status"] == ST_ABORTED, record
    dut._log.info("abort completed the running job, %d read-ahead and %d later descriptors once each", DESC_AHEAD, 6 - DESC_AHEAD)

    # A descriptor announced after the abort is held by PAUSE and by CTRL.ENABLE, then runs
    await bench.post(2, [attention_desc(tag=0x607, seq_id=77)])
    await idle_cycles(dut, 150)
    assert_read_once(bench, 2, range(7))
    await apb.write(CTRL, 1)
    await idle_cycles(dut, 150)
    assert_read_once(bench, 2, range(8))
    assert len(bench.store.jobs) == 1 and bench.record(0x607) is None, "paused ring dispatched after the abort"
    await apb.write(ring_reg(2, "CTRL"), 0)
    await release_all(bench, lambda: bench.record(0x607) is not None)
    assert bench.record(0x607)["status"] == ST_SUCCESS
    assert await apb.read(ring_reg(2, "HEAD")) == 8
    for tag in range(0x600, 0x608):
        bench.record(tag)  # each tag completed at most once
    assert len(bench.records.records) == 8
    dut._log.info("descriptor after the abort ran once PAUSE was cleared")


@cocotb.test()
async def read_ahead_read_error(dut):
    """A read error in the middle of the read-ahead completes that descriptor with bus error and
    tag 0 at HEAD, and the ring goes on with the next one."""
    await start(dut, seed=25)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    bench.mem.error_addrs.add(RING_BASE[3] + 64 * 2)

    await apb.write(ring_reg(3, "CTRL"), 0x1)
    await bench.post(3, [attention_desc(tag=0x700 + i, seq_id=80 + i) for i in range(6)])
    await idle_cycles(dut, 150)
    assert_read_once(bench, 3, range(DESC_AHEAD))
    assert not bench.records.records, "a descriptor completed on the paused ring"
    await apb.write(ring_reg(3, "CTRL"), 0)
    await release_all(bench, lambda: len(bench.records.records) == 6)
    by_index = {record["ring_index"]: record for record in bench.records.records}
    assert by_index[2]["status"] == ST_BUS and by_index[2]["tag"] == 0 and by_index[2]["queue"] == 3, by_index[2]
    for index in (0, 1, 3, 4, 5):
        assert by_index[index]["status"] == ST_SUCCESS and by_index[index]["tag"] == 0x700 + index, by_index[index]
    assert [job["tag"] for _, job in bench.store.jobs] == [0x700, 0x701, 0x703, 0x704, 0x705]
    assert_read_once(bench, 3, range(6))
    assert await apb.read(ring_reg(3, "HEAD")) == 6
    assert (await apb.read(ERR_INFO)) & 0xFF == ST_BUS
    dut._log.info("unreadable descriptor 2 completed with bus error and tag 0, the others ran")


@cocotb.test()
async def read_ahead_drain_tail(dut):
    """A drain whose recorded tail lies inside the read-ahead dispatches nothing past it; the
    descriptors read ahead beyond it stay held and are not read again."""
    await start(dut, seed=27)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    # Two running jobs, a drain at tail 3 with one more waiting, then three descriptors more
    await bench.post(1, [attention_desc(tag=0x800 + i, seq_id=90 + i) for i in range(3)])
    await bench.wait_dispatch(2)
    await apb.write(ring_reg(1, "CTRL"), 0x2)
    await bench.post(1, [attention_desc(tag=0x803 + i, seq_id=93 + i) for i in range(3)])
    await idle_cycles(dut, 150)
    assert_read_once(bench, 1, range(2 + DESC_AHEAD))

    # Finish every job up to the tail; the drain then pauses the ring
    release_done(bench)
    _, job = await bench.wait_dispatch(3)
    assert job["tag"] == 0x802
    await release_all(bench, lambda: bench.record(0x802) is not None)
    await wait_drained(bench, 1)
    await idle_cycles(dut, 100)
    assert await apb.read(ring_reg(1, "CTRL")) == 0x1, "ring not paused by its drain"
    assert len(bench.store.jobs) == 3, "a descriptor past the drain tail was dispatched"
    assert await apb.read(ring_reg(1, "HEAD")) == 3
    dut._log.info("drain stopped at tail 3 with descriptors 3 and 4 read ahead")

    # Clear PAUSE: the descriptors past the tail run without a second read
    await apb.write(ring_reg(1, "CTRL"), 0)
    await release_all(bench, lambda: len(bench.records.records) == 6)
    assert [job["tag"] for _, job in bench.store.jobs] == list(range(0x800, 0x806))
    assert_read_once(bench, 1, range(6))
    dut._log.info("descriptors past the drain tail ran after PAUSE was cleared")


@cocotb.test()
async def read_ahead_base_and_size_change(dut):
    """BASE and SIZE written while the ring is empty apply to the next descriptor read, and HEAD
    is used modulo the new size."""
    await start(dut, seed=29)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    await bench.post(0, [attention_desc(tag=0x900 + i, seq_id=100 + i) for i in range(10)])
    await release_all(bench, lambda: len(bench.records.records) == 10)
    assert await apb.read(ring_reg(0, "HEAD")) == 10
    await apb.write(CRING_HEAD, 10)

    # Move the empty ring to a new base with 8 entries, where HEAD 10 is index 2
    new_base = 0x90000
    await apb.write(ring_reg(0, "BASE_LO"), new_base)
    await apb.write(ring_reg(0, "SIZE"), 3)
    assert (await apb.read(ring_reg(0, "STATUS"))) & 0x8, "ring not empty after the SIZE change"
    await idle_cycles(dut, 50)
    assert_read_once(bench, 0, [], base=new_base, size=8 * 64)
    tags = []
    for step in range(7):
        index = (2 + step) % 8
        tag = 0x910 + step
        bench.mem.put(new_base + 64 * index, attention_desc(tag=tag, seq_id=110 + step))
        tags.append((index, tag))
    await apb.write(ring_reg(0, "TAIL"), (2 + 7) % 8)
    await release_all(bench, lambda: len(bench.records.records) == 17)
    for index, tag in tags:
        record = bench.record(tag)
        assert record["status"] == ST_SUCCESS and record["ring_index"] == index, record
    assert [job["tag"] for _, job in bench.store.jobs[10:]] == [tag for _, tag in tags]
    assert_read_once(bench, 0, [2, 3, 4, 5, 6, 7, 0], base=new_base, size=8 * 64)
    assert_read_once(bench, 0, range(10))
    assert await apb.read(ring_reg(0, "HEAD")) == 1
    dut._log.info("reads followed the new BASE from HEAD modulo the new SIZE and wrapped")


@cocotb.test()
async def pause_and_drain_orders(dut):
    """PAUSE and DRAIN written together or one after the other within a few cycles: nothing is
    dispatched while PAUSE is set, and the drain ends only with PAUSE clear, then pauses the ring."""
    await start(dut, seed=31)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb

    # Each ring gets three descriptors (two run at once, one waits for a context) and one order
    orders = {0: [0x3], 1: [0x1, 0x3], 2: [0x2, 0x1], 3: [0x3]}
    for queue, writes in orders.items():
        tags = [0xA00 + 0x10 * queue + i for i in range(3)] if queue != 3 else []
        start_jobs = len(bench.store.jobs)
        if tags:
            await bench.post(queue, [attention_desc(tag=tag, seq_id=120 + tag % 64) for tag in tags])
            await bench.wait_dispatch(start_jobs + 2)
            await idle_cycles(dut, 30)
        for value in writes:
            await apb.write(ring_reg(queue, "CTRL"), value)
        label = " then ".join(f"0x{value:x}" for value in writes)

        # Nothing more is dispatched, and the drain waits, while PAUSE stays set
        frozen = len(bench.store.jobs)
        assert frozen == start_jobs + (2 if tags else 0), f"ring {queue} ({label}) dispatched around the writes"
        release_done(bench)
        for _ in range(4):
            await idle_cycles(dut, 75)
            assert len(bench.store.jobs) == frozen, f"ring {queue} ({label}) dispatched while PAUSE was set"
            status = await apb.read(ring_reg(queue, "STATUS"))
            assert status & 0x3 == 0x3, f"ring {queue} ({label}) STATUS 0x{status:x} while paused with the drain waiting"
            assert not (await apb.read(IRQ_STATUS)) & (1 << (4 + queue)), f"ring {queue} ({label}) DRAINED while PAUSE was set"
        for tag in tags[:2]:
            assert bench.record(tag)["status"] == ST_SUCCESS

        # Clear PAUSE: the rest up to the tail runs, then the drain ends and pauses the ring
        await apb.write(ring_reg(queue, "CTRL"), 0)
        await release_all(bench, lambda: all(bench.record(tag) is not None for tag in tags))
        await wait_drained(bench, queue)
        await idle_cycles(dut, 10)
        assert await apb.read(ring_reg(queue, "CTRL")) == 0x1, f"ring {queue} ({label}) not paused by its drain"
        assert await apb.read(ring_reg(queue, "STATUS")) & 0x3 == 0x1
        await apb.write(IRQ_STATUS, 0xFF)
        dut._log.info("ring %d (%s): drain waited for PAUSE to clear, then ended and paused the ring", queue, label)


@cocotb.test()
async def commit_edge_against_dispatch(dut):
    """A descriptor of the old generation granted at or before the edge that ends a COMMIT
    transfer runs with the old configuration, and one granted later fails with stale slot. The
    grant is swept across the edge by freeing a context at a chosen cycle."""
    await start(dut, seed=33)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    store = bench.store
    grant = dut.u_queue_mgr.grant
    outcomes = set()

    for step in range(8):
        free_at = step
        generation = await apb.read(slot_reg(0, "GENERATION"))
        old_scale = f32_bits(0.125 * (step + 1))
        new_scale = f32_bits(0.125 * (step + 2))
        await apb.write(slot_reg(0, "SCORE_SCALE"), new_scale)

        # Hold the checked head back with no free context
        store.free = 0
        tag = 0xB00 + step
        await bench.post(0, [attention_desc(tag=tag, seq_id=130 + step, generation=generation)])
        await idle_cycles(dut, 40)

        # Commit, and free a context a chosen number of cycles after the transfer starts
        ends, grants = [], []
        commit = None
        for cycle in range(14):
            await FallingEdge(dut.clk)
            if cycle == 1:
                commit = cocotb.start_soon(apb.write(slot_reg(0, "COMMIT"), 1))
            if cycle == 1 + free_at:
                store.free = 0b01
            await ReadOnly()
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                ends.append(cycle)
            if int(grant.value):
                grants.append(cycle)
        await FallingEdge(dut.clk)
        await commit
        await release_all(bench, lambda: bench.record(tag) is not None)
        record = bench.record(tag)
        end = ends[0]
        dispatched = [job for _, job in store.jobs if job["tag"] == tag]
        if not grants:
            raise AssertionError(f"step {step}: no grant within 12 cycles of the commit")
        assert len(grants) == 1 and grants[0] > 0, f"step {step}: grants in cycles {grants}"
        old = grants[0] <= end
        when = "before" if grants[0] < end else "at" if grants[0] == end else "after"
        outcomes.add(when)
        if old:
            assert record["status"] == ST_SUCCESS and dispatched, f"step {step}: {record}"
            score = dispatched[0]["score_c"]
            assert score == old_scale, f"step {step}: score_c 0x{score:08x}, expected the old 0x{old_scale:08x}"
        else:
            assert record["status"] == ST_STALE_SLOT and not dispatched, f"step {step}: {record}"
        await apb.write(CRING_HEAD, len(bench.records.records) % 16)
        dut._log.info("grant %d cycles %s the edge that ends the commit: %s", abs(grants[0] - end), when, "dispatched" if dispatched else "stale slot")
    assert outcomes == {"before", "at", "after"}, f"the sweep did not reach every side of the edge: {outcomes}"


@cocotb.test()
async def abort_edge_against_dispatch(dut):
    """An invalidation granted at or before the edge that ends a ring's ABORT transfer is
    dispatched and runs to completion, and one granted later completes as aborted without
    dispatch. The grant is swept across the edge by letting the previous invalidation go."""
    await start(dut, seed=35)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    commands = bench.commands
    grant = dut.u_queue_mgr.grant
    outcomes = set()

    for step in range(10):
        commands.inval_accept = False
        first, second = 0xC00 + 2 * step, 0xC01 + 2 * step
        await bench.post(1, [dict(opcode=OP_INVAL_SEQ, tag=first, seq_id=first), dict(opcode=OP_INVAL_SEQ, tag=second, seq_id=second)])
        await wait_for(dut, lambda: any(inval["seq"] == first for inval in commands.invals) or int(dut.inval_req_valid.value), 500, "the first invalidation")
        await idle_cycles(dut, 40)

        # Abort, and let the first invalidation go a chosen number of cycles after the transfer starts
        ends, grants = [], []
        abort = None
        for cycle in range(16):
            await FallingEdge(dut.clk)
            if cycle == 1:
                abort = cocotb.start_soon(apb.write(ring_reg(1, "CTRL"), 0x4))
            if cycle == 1 + step // 2:
                commands.inval_accept = True
            await ReadOnly()
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                ends.append(cycle)
            if (int(grant.value) >> 1) & 1:
                grants.append(cycle)
        await FallingEdge(dut.clk)
        await abort
        record = await bench.wait_record(second)
        assert (await bench.wait_record(first))["status"] == ST_SUCCESS
        assert len(grants) == 1, f"step {step}: grants of ring 1 in cycles {grants}"
        end = ends[0]
        when = "before" if grants[0] < end else "at" if grants[0] == end else "after"
        outcomes.add(when)
        dispatched = any(inval["seq"] == second for inval in commands.invals)
        if grants[0] <= end:
            assert dispatched and record["status"] == ST_SUCCESS, f"step {step}: grant {when} the abort edge, {record}"
        else:
            assert not dispatched and record["status"] == ST_ABORTED, f"step {step}: grant {when} the abort edge, {record}"
        await idle_cycles(dut, 20)
        assert not (await apb.read(ring_reg(1, "STATUS"))) & 0x4, f"step {step}: ring 1 still aborting"
        await apb.write(CRING_HEAD, len(bench.records.records) % 16)
        dut._log.info("grant %d cycles %s the edge that ends the abort: %s", abs(grants[0] - end), when, "ran" if dispatched else "aborted")
    assert {"at", "after"} <= outcomes, f"the sweep did not reach both sides of the edge: {outcomes}"


def commit_config(number):
    """Slot fields of the number-th commit. Consecutive commits differ in every field."""
    odd = number % 2
    return dict(
        head_dim=0 if odd else 1,
        group=4 if odd else 8,
        page=odd,
        fp8=odd,
        causal=odd,
        window=100 + number,
        score_scale=0.125 * (number + 1),
        k_scale=1.5 + number,
        v_scale=0.25 * (number + 1),
        k_inv_scale=1.0 / (1.5 + number),
        v_inv_scale=4.0 + number,
    )


async def write_shadow(apb, slot, config):
    await apb.write(slot_reg(slot, "CFG"), slot_cfg_word(config["head_dim"], config["group"], config["page"], config["fp8"], config["causal"]))
    await apb.write(slot_reg(slot, "WINDOW"), config["window"])
    for name in ("score_scale", "k_scale", "v_scale", "k_inv_scale", "v_inv_scale"):
        await apb.write(slot_reg(slot, name.upper()), f32_bits(config[name]))


def expected_job_slot(config, qtok):
    fp8 = config["fp8"]
    return dict(
        head_dim=config["head_dim"],
        group=config["group"],
        rows=config["group"] * qtok,
        page=config["page"],
        fp8=fp8,
        causal=config["causal"],
        window=config["window"],
        score_c=f32_product(config["score_scale"], config["k_scale"]) if fp8 else f32_bits(config["score_scale"]),
        v_scale=f32_bits(config["v_scale"]) if fp8 else FP32_ONE,
        k_inv_scale=f32_bits(config["k_inv_scale"]),
        v_inv_scale=f32_bits(config["v_inv_scale"]),
    )


@cocotb.test()
async def commit_edge_against_waiting_heads(dut):
    """An offered attention head that waits for a context, a job-table entry or its turn while a
    COMMIT of its slot lands is granted with the slot and generation of one side of the edge that
    ends the transfer: the old ones at or before it, the new ones after it, every field from the
    same side. A head naming the old generation fails with stale slot after the edge, and one
    naming the new generation fails at or before it. The commit is swept across the release of
    the resource the head waits for."""
    await start(dut, seed=37)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    store = bench.store
    records = bench.records
    records.ready_chance = 1.0
    mgr = dut.u_queue_mgr
    slot = 2
    qtok = 2
    tags = iter(range(0xD000, 0xE000))
    commits = 0
    await write_shadow(apb, slot, commit_config(commits))
    await apb.write(slot_reg(slot, "COMMIT"), 1)
    outcomes = set()

    async def fill_table(count):
        """Hold the record writes and fill the job table with rejected descriptors of ring 3."""
        records.hold = True
        filler = [dict(opcode=0x3F, tag=next(tags)) for _ in range(count)]
        await bench.post(3, filler)
        await wait_for(dut, lambda: int(mgr.in_use.value) == 0xFF, 500, "a full job table")
        return [fields["tag"] for fields in filler]

    # Sweep each reason over commit starts from before to after the release of the resource.
    # A head naming the new generation is a stale-slot reject before the commit, which needs no
    # context, so only the old generation can wait for a context.
    plans = {"context": (0, range(-6, 6), (False,)), "entry": (1, range(0, 16), (False, True)), "turn": (2, range(2, 18), (False, True))}
    for reason, (target, offsets, namings) in plans.items():
        seen = set()
        for offset in offsets:
            for names_new in namings:
                old = commit_config(commits)
                new = commit_config(commits + 1)
                generation = await apb.read(slot_reg(slot, "GENERATION"))
                await write_shadow(apb, slot, new)

                # Hold the head back
                others = []
                if reason == "context":
                    store.free = 0
                else:
                    others = await fill_table(8)
                if reason == "turn":
                    competitor = dict(opcode=0x3F, tag=next(tags))
                    others.append(competitor["tag"])
                    await bench.post(1, [competitor])
                tag = next(tags)
                named = (generation + int(names_new)) & 0xFFFF
                await bench.post(target, [attention_desc(tag=tag, slot=slot, qtok=qtok, seq_id=140 + tag % 64, generation=named)])
                await wait_for(dut, lambda: (int(mgr.offer.value) >> target) & 1, 500, "the offered head")
                await idle_cycles(dut, 4)

                # Release at cycle 8 and start the commit at cycle 8 + offset
                ends, grants, held = [], [], set()
                commit = None
                for cycle in range(40):
                    await FallingEdge(dut.clk)
                    if cycle == 8 + offset:
                        commit = cocotb.start_soon(apb.write(slot_reg(slot, "COMMIT"), 1))
                    if cycle == 8:
                        if reason == "context":
                            store.free = 0b01
                        else:
                            records.hold = False
                    await ReadOnly()
                    if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                        ends.append(cycle)
                    granted = (int(mgr.grant.value) >> target) & 1
                    if granted:
                        grants.append(cycle)
                    elif (int(mgr.offer.value) >> target) & 1 and not int(mgr.u_dispatch.bubble.value):
                        if (int(mgr.u_dispatch.request.value) >> target) & 1:
                            held.add("turn")
                        elif not int(mgr.free_valid.value):
                            held.add("entry")
                        elif not int(mgr.u_dispatch.ctx_open.value):
                            held.add("context")
                await FallingEdge(dut.clk)
                await commit
                commits += 1
                await release_all(bench, lambda: all(bench.record(other) is not None for other in others + [tag]))

                # Check the slot and generation against the side of the edge
                label = f"{reason} offset {offset} naming the {'new' if names_new else 'old'} generation"
                assert len(ends) == 1 and len(grants) == 1, f"{label}: commit ends {ends}, grants {grants}"
                assert reason in held, f"{label}: head held by {held or 'nothing'}"
                after = grants[0] > ends[0]
                when = "before" if grants[0] < ends[0] else "at" if grants[0] == ends[0] else "after"
                record = bench.record(tag)
                dispatched = [job for _, job in store.jobs if job["tag"] == tag]
                if after == names_new:
                    assert record["status"] == ST_SUCCESS and len(dispatched) == 1, f"{label}, grant {when} the edge: {record}"
                    wanted = expected_job_slot(new if after else old, qtok)
                    got = {name: dispatched[0][name] for name in wanted}
                    assert got == wanted, f"{label}, grant {when} the edge: job slot fields {got}, expected {wanted}"
                else:
                    assert record["status"] == ST_STALE_SLOT and not dispatched, f"{label}, grant {when} the edge: {record}"
                seen.add(when)
                outcomes.add((reason, when, names_new))
                await apb.write(CRING_HEAD, len(records.records) % 16)
                dut._log.info("%s: grant %s the edge that ends the commit, %s", label, when, "dispatched" if dispatched else "stale slot")
        assert seen == {"before", "at", "after"}, f"{reason}: the sweep reached only {seen}"
    dut._log.info("every wait reached every side of the commit edge with both generations: %d outcomes", len(outcomes))


def weighted_turns(counts, weights):
    """Ring of each grant when every ring always has a dispatchable head: each ring in turn takes
    up to its weight, or what it has left."""
    remaining = list(counts)
    order = []
    ring = 0
    while any(remaining):
        take = min(max(weights[ring], 1), remaining[ring])
        order += [ring] * take
        remaining[ring] -= take
        ring = (ring + 1) % len(counts)
    return order


def follower(opcode, tag, seq):
    if opcode == OP_INVAL_SEQ:
        return dict(opcode=OP_INVAL_SEQ, tag=tag, seq_id=seq)
    return attention_desc(tag=tag, seq_id=seq)


@cocotb.test()
async def turn_kept_after_rejected_head(dut):
    """A descriptor completed at HEAD without dispatch counts as one dispatch of its ring's turn,
    and the ring keeps the turn while its next head, already read, is being checked. With nothing
    read behind the rejected head the turn passes on."""
    await start(dut, seed=37)
    bench = Bench(dut)
    await bench.setup()
    apb = bench.apb
    grant = dut.u_queue_mgr.grant
    grants = []

    # Short descriptor reads keep every ring's read-ahead full while it dispatches
    bench.mem.latency = 3

    async def watch_grants():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            value = int(grant.value)
            if value:
                grants.append(value.bit_length() - 1)

    cocotb.start_soon(watch_grants())

    # Rejected head on ring 0, its followers, and ring 1's descriptors
    cases = [
        ("unknown opcode", 2, "opcode", OP_ATTENTION, 4, 4),
        ("stale generation", 3, "stale", OP_ATTENTION, 4, 4),
        ("unreadable", 2, "read error", OP_INVAL_SEQ, 4, 4),
        ("unknown opcode with nothing read behind it", 2, "opcode", OP_ATTENTION, 0, 2),
    ]
    tags = iter(range(0xD00, 0xE00))
    for label, weight, fault, opcode, followers, others in cases:
        await apb.write(ring_reg(0, "WEIGHT"), weight)
        await apb.write(ring_reg(0, "CTRL"), 0x1)
        await apb.write(ring_reg(1, "CTRL"), 0x1)

        # Post the rejected head, then the followers on both rings
        x_tag = next(tags)
        if fault == "opcode":
            x_desc, x_status = dict(opcode=0x3F, tag=x_tag), ST_BAD_DESC
        elif fault == "stale":
            x_desc, x_status = attention_desc(tag=x_tag, seq_id=300, generation=2), ST_STALE_SLOT
        else:
            bench.mem.error_addrs.add(RING_BASE[0] + 64 * bench.tail[0])
            x_desc, x_status = attention_desc(tag=x_tag, seq_id=300), ST_BUS
        ring0 = [x_desc] + [follower(opcode, next(tags), 310 + i) for i in range(followers)]
        ring1 = [follower(opcode, next(tags), 320 + i) for i in range(others)]
        await bench.post(0, ring0)
        await bench.post(1, ring1)
        await idle_cycles(dut, 300)

        # Release both rings together with CTRL.ENABLE clear
        first_record = len(bench.records.records)
        first_grant = len(grants)
        await apb.write(CTRL, 0)
        await apb.write(ring_reg(0, "CTRL"), 0)
        await apb.write(ring_reg(1, "CTRL"), 0)
        await apb.write(CTRL, 1)
        total = len(ring0) + len(ring1)
        await release_all(bench, lambda: len(bench.records.records) == first_record + total)

        # Ring of every grant, the rejected head included
        order = grants[first_grant:]
        expected = weighted_turns([len(ring0), len(ring1)], [weight, 1])
        shown = "".join("AB"[ring] for ring in order)
        assert order == expected, f"{label}, weight {weight}: grants {shown}, expected {''.join('AB'[ring] for ring in expected)}"
        rejected = [record for record in bench.records.records[first_record:] if record["queue"] == 0 and record["status"] != ST_SUCCESS]
        assert len(rejected) == 1 and rejected[0]["status"] == x_status, f"{label}: rejected records {rejected}"
        assert rejected[0]["tag"] == (0 if fault == "read error" else x_tag), rejected[0]
        bench.mem.error_addrs.clear()
        await apb.write(CRING_HEAD, len(bench.records.records) % 16)
        dut._log.info("%s at HEAD, weight %d: grants %s", label, weight, shown)
