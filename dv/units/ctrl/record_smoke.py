"""Completion record cases: lost record writes, the abort status against the last write response and late query errors."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from ctrl_env import (
    CMD_DESC,
    COUNTERS,
    CRING_HEAD,
    CRING_TAIL,
    ERR_INFO,
    ERR_SLOT,
    ERR_TAG,
    EV_APPEND_DONE,
    EV_COPY_DONE,
    EV_ERROR,
    EV_OUTPUT_DONE,
    IRQ_COMPLETION,
    IRQ_ERROR,
    IRQ_STATUS,
    OP_COPY,
    OP_INVAL_SEQ,
    RECORD,
    ST_ABORTED,
    ST_BUS,
    ST_DECODE,
    ST_SUCCESS,
    Apb,
    Commands,
    DescMemory,
    Events,
    Store,
    attention_desc,
    ring_reg,
    start,
    wait_for,
)
from queue_smoke import CRING_BASE, Bench

ST_RECORD_LOST = 8
CRING_ENTRIES = 16
COPY_DONE_DATA = (8 << 4) | (8 << 16)

# Cycles from the last write response on AXI to its completion event at the job table: finalize
# takes 3, the append engine 7 or more
OUTPUT_EVENT_LAG = 3
APPEND_EVENT_LAG = 7

# A job whose last write response came this many cycles before the abort keeps its status
ABORT_WINDOW = 16


class LossyRecordMemory:
    """Takes record writes, answers chosen ring slots with an error response and can hold the
    B responses back, then return them one per cycle."""

    def __init__(self, dut, b_latency=6):
        self.dut = dut
        self.b_latency = b_latency
        self.records = []
        self.lost_addrs = set()
        self.hold = False
        self.aw_taken = 0
        self.aw = []
        self.w = []
        self.pending_b = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            aw_ready = int(random.random() < 0.6)
            w_ready = int(random.random() < 0.6)
            dut.rec_aw_ready.value = aw_ready
            dut.rec_w_ready.value = w_ready
            if int(dut.rec_aw_valid.value) and aw_ready:
                assert int(dut.rec_aw_beats.value) == 1
                self.aw.append(int(dut.rec_aw_addr.value))
                self.aw_taken += 1
            if int(dut.rec_w_valid.value) and w_ready:
                assert int(dut.rec_w_last.value) == 1
                self.w.append((int(dut.rec_w_data.value), int(dut.rec_w_strb.value)))
            while self.aw and self.w:
                addr = self.aw.pop(0)
                data, strobe = self.w.pop(0)
                self.pending_b.append((cycle + self.b_latency, addr, data, strobe))

            # Answer the oldest write once it is due and not held
            dut.rec_b_valid.value = 0
            dut.rec_b_error.value = 0
            if self.pending_b and self.pending_b[0][0] <= cycle and not self.hold:
                _, addr, data, strobe = self.pending_b.pop(0)
                if strobe == (1 << 32) - 1:
                    offset = 0
                elif strobe == ((1 << 32) - 1) << 32:
                    offset = 32
                else:
                    raise AssertionError(f"record strobe 0x{strobe:016x} is not one 32-byte half")
                fields = RECORD.unpack((data >> (8 * offset)) & ((1 << 256) - 1))
                lost = addr + offset in self.lost_addrs
                self.records.append({"addr": addr + offset, "lost": lost, "cycle": cycle, **fields})
                dut.rec_b_valid.value = 1
                dut.rec_b_error.value = int(lost)


class RecordBench(Bench):
    """The queue manager bench with a completion ring that can lose records."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = Apb(dut)
        self.mem = DescMemory(dut)
        self.records = LossyRecordMemory(dut)
        self.events = Events(dut)
        self.store = Store(dut)
        self.commands = Commands(dut)
        self.tail = [0, 0, 0, 0]

    async def counters(self):
        return {name: await self.apb.read(COUNTERS[name]) for name in ("JOBS_DONE", "JOBS_FAILED", "RECORDS_LOST")}


def slot_addr(slot):
    return CRING_BASE + 32 * (slot % CRING_ENTRIES)


async def copy_burst(bench, queue, tags, statuses):
    """Complete three copies on one ring, one record after the other, and return their
    B responses back to back."""
    dut = bench.dut
    records = bench.records
    commands = bench.commands
    taken = len(commands.cmds)
    copies = [dict(opcode=OP_COPY, tag=tag, src_page=queue, dst_page=index, k_lines=8, v_lines=8) for index, tag in enumerate(tags)]
    await bench.post(queue, copies, layout=CMD_DESC)
    await wait_for(dut, lambda: len(commands.cmds) >= taken + len(tags), 2000, f"copies of ring {queue}")
    jobs = [cmd["job"] for cmd in commands.cmds[taken:]]

    # Hand each record to the bus before the next one completes, holding every response
    records.hold = True
    written = len(records.records)
    for job, status in zip(jobs, statuses):
        issued = records.aw_taken
        bench.events.send("append", job, EV_COPY_DONE, status, COPY_DONE_DATA)
        await wait_for(dut, lambda: records.aw_taken > issued, 500, "record address")
    for _ in range(2 * records.b_latency):
        await FallingEdge(dut.clk)
    records.hold = False
    await wait_for(dut, lambda: len(records.records) == written + len(tags), 500, "record responses")
    burst = records.records[written:]
    cycles = [record["cycle"] for record in burst]
    assert cycles == list(range(cycles[0], cycles[0] + len(tags))), f"responses not back to back: cycles {cycles}"
    return burst


async def check_burst(bench, label, queue, burst, before, tail_before):
    """Registers after a burst, expected from the records as written and the register map."""
    apb = bench.apb
    dut = bench.dut
    raised = [record for record in burst if record["lost"] or record["status"] != ST_SUCCESS]
    lost = [index for index, record in enumerate(burst) if record["lost"]]
    after = await bench.counters()
    tail = await apb.read(CRING_TAIL)
    expected_tail = (tail_before + len(burst)) % CRING_ENTRIES
    assert tail == expected_tail, f"{label}: CRING_TAIL {tail}, expected {expected_tail}"
    done = after["JOBS_DONE"] - before["JOBS_DONE"]
    failed = after["JOBS_FAILED"] - before["JOBS_FAILED"]
    assert done == len(burst), f"{label}: JOBS_DONE went up by {done}, expected {len(burst)}"
    assert failed == len(raised), f"{label}: JOBS_FAILED went up by {failed}, expected {len(raised)}"
    counted = after["RECORDS_LOST"] - before["RECORDS_LOST"]
    assert counted == len(lost), f"{label}: RECORDS_LOST went up by {counted}, expected {len(lost)}"
    status = await apb.read(IRQ_STATUS)
    assert status & (IRQ_COMPLETION | IRQ_ERROR) == IRQ_COMPLETION | IRQ_ERROR, f"{label}: IRQ_STATUS 0x{status:x}"
    assert int(dut.irq.value) == 1, f"{label}: irq low with COMPLETION and ERROR enabled"

    # The last record that raised ERROR names itself
    last = raised[-1]
    if last["lost"]:
        expected_info = ST_RECORD_LOST | (queue << 8) | (last["status"] << 16)
    else:
        expected_info = last["status"] | (queue << 8)
    expected_tag = last["tag"] | (last["ring_index"] << 16)
    info = await apb.read(ERR_INFO)
    tag = await apb.read(ERR_TAG)
    assert info == expected_info, f"{label}: ERR_INFO 0x{info:06x}, expected 0x{expected_info:06x}"
    assert tag == expected_tag, f"{label}: ERR_TAG 0x{tag:08x}, expected 0x{expected_tag:08x}"

    # The slot of the last lost record holds no valid record
    slot = await apb.read(ERR_SLOT)
    expected_slot = (tail_before + lost[-1]) % CRING_ENTRIES
    assert slot == expected_slot, f"{label}: ERR_SLOT {slot}, expected {expected_slot}"
    return info


@cocotb.test()
async def lost_records(dut):
    """A record write with an error response on each ring, at the first, middle and last
    response of a burst, own status success or bus error."""
    await start(dut, seed=21)
    bench = RecordBench(dut)
    await bench.setup()
    apb = bench.apb
    records = bench.records

    for queue in range(4):
        for position, name in enumerate(("first", "middle", "last")):
            label = f"ring {queue}, {name} record lost"
            own = ST_BUS if (queue + position) % 2 else ST_SUCCESS
            tags = [0x400 + (queue << 6) + (position << 2) + index for index in range(3)]
            statuses = [own if index == position else ST_SUCCESS for index in range(3)]

            # Start from a clear interrupt status and an empty completion ring
            await apb.write(IRQ_STATUS, 0xFF)
            tail_before = await apb.read(CRING_TAIL)
            before = await bench.counters()
            records.lost_addrs = {slot_addr(tail_before + position)}
            burst = await copy_burst(bench, queue, tags, statuses)
            assert [record["tag"] for record in burst] == tags, f"{label}: records {[hex(record['tag']) for record in burst]}"
            assert burst[position]["lost"] and burst[position]["status"] == own
            info = await check_burst(bench, label, queue, burst, before, tail_before)
            await apb.write(CRING_HEAD, (tail_before + 3) % CRING_ENTRIES)
            dut._log.info("%s: ERR_INFO 0x%06x, ERR_TAG 0x%08x, ERR_SLOT %d", label, info, burst[position]["tag"] | (burst[position]["ring_index"] << 16), (tail_before + position) % CRING_ENTRIES)

    # A later failed record replaces the lost one in ERR_INFO and clears its own status
    label = "ring 2, lost record then a failed one"
    await apb.write(IRQ_STATUS, 0xFF)
    tail_before = await apb.read(CRING_TAIL)
    before = await bench.counters()
    records.lost_addrs = {slot_addr(tail_before)}
    tags = [0x500, 0x501, 0x502]
    burst = await copy_burst(bench, 2, tags, [ST_BUS, ST_SUCCESS, ST_BUS])
    info = await check_burst(bench, label, 2, burst, before, tail_before)
    assert info >> 16 == 0, f"{label}: ERR_INFO 0x{info:06x} keeps a lost record's status"
    dut._log.info("%s: ERR_INFO 0x%06x", label, info)

    # Lose two records in a row, so that the second one's own status replaces the first one's
    label = "ring 3, two lost records in a row"
    await apb.write(CRING_HEAD, (tail_before + 3) % CRING_ENTRIES)
    await apb.write(IRQ_STATUS, 0xFF)
    tail_before = await apb.read(CRING_TAIL)
    before = await bench.counters()
    records.lost_addrs = {slot_addr(tail_before), slot_addr(tail_before + 1)}
    burst = await copy_burst(bench, 3, [0x510, 0x511, 0x512], [ST_BUS, ST_SUCCESS, ST_SUCCESS])
    info = await check_burst(bench, label, 3, burst, before, tail_before)
    assert info == ST_RECORD_LOST | (3 << 8), f"{label}: ERR_INFO 0x{info:06x} keeps the first lost record's status"
    dut._log.info("%s: ERR_INFO 0x%06x, ERR_SLOT %d", label, info, (tail_before + 1) % CRING_ENTRIES)

    bench.check_addresses()
    assert await apb.read(ring_reg(2, "HEAD")) == 12
    dut._log.info("%d records, %d lost, all at consecutive ring slots", len(records.records), sum(record["lost"] for record in records.records))


async def abort_with_event(bench, queue, source, job, kind, offset):
    """Abort a ring, whose request the job table takes at the edge A that ends the APB
    transfer, and have one event reach the table at edge A + offset."""
    dut = bench.dut
    await FallingEdge(dut.clk)

    # The transfer starts here, so it ends at the third rising edge
    write = cocotb.start_soon(bench.apb.write(ring_reg(queue, "CTRL"), 0x4))

    # An event queued after a falling edge is driven at the next one and taken at the rising
    # edge after that
    for _ in range(1 + offset):
        await FallingEdge(dut.clk)
    await Timer(1, unit="ns")
    bench.events.send(source, job, kind, ST_SUCCESS)
    await write


async def abort_after_event(bench, queue, source, job, kind, cycles):
    """Send one event, then abort the ring so that the table takes the request cycles later."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    bench.events.send(source, job, kind, ST_SUCCESS)

    # The event is taken at the next rising edge, and the transfer takes three
    for _ in range(cycles - 3):
        await FallingEdge(dut.clk)
    await bench.apb.write(ring_reg(queue, "CTRL"), 0x4)


@cocotb.test()
async def abort_against_last_response(dut):
    """An abort before the last write response of a job aborts it, also with every write
    issued, and an abort at least 16 cycles after that response leaves the job's own status."""
    await start(dut, seed=23)
    bench = RecordBench(dut)
    await bench.setup()
    events = bench.events
    store = bench.store

    # Last response at the abort edge, well after it, and a window before it
    cases = [
        ("output", OUTPUT_EVENT_LAG, ST_ABORTED),
        ("output", OUTPUT_EVENT_LAG + 20, ST_ABORTED),
        ("output", OUTPUT_EVENT_LAG - ABORT_WINDOW - 8, ST_SUCCESS),
        ("new rows", APPEND_EVENT_LAG + 2, ST_ABORTED),
        ("new rows", APPEND_EVENT_LAG + 20, ST_ABORTED),
        ("new rows", APPEND_EVENT_LAG - ABORT_WINDOW - 24, ST_SUCCESS),
    ]

    dispatched = 0
    for number, (last, offset, expected) in enumerate(cases):
        queue = number % 4
        tag = 0x600 + number
        lag = OUTPUT_EVENT_LAG if last == "output" else APPEND_EVENT_LAG
        label = f"ring {queue}, last response from {last} {offset - lag} cycles after the abort"
        new_rows = 1 if last == "new rows" else 0
        await bench.post(queue, [attention_desc(tag=tag, seq_id=50 + number, new_rows=new_rows, qpos0=40)])
        dispatched += 1
        ctx, job = await bench.wait_dispatch(dispatched)
        assert job["tag"] == tag
        for _ in range(20):
            await FallingEdge(dut.clk)
        store.release(ctx)

        # The output event of a job with new rows comes well before the abort
        source, kind = ("finalize", EV_OUTPUT_DONE) if last == "output" else ("append", EV_APPEND_DONE)
        if last == "new rows":
            events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
            for _ in range(40):
                await FallingEdge(dut.clk)
        if offset >= 0:
            await abort_with_event(bench, queue, source, job["job"], kind, offset)
        else:
            await abort_after_event(bench, queue, source, job["job"], kind, -offset)
        record = await bench.wait_record(tag)
        assert record["status"] == expected, f"{label}: status {record['status']}, expected {expected}"
        await wait_for(dut, lambda: int(dut.dispatch_job_kill.value) == 0, 50, "job kill to drop")
        dut._log.info("%s: status %d", label, record["status"])

    # A job that failed before the abort keeps its status
    queue = 1
    tag = 0x680
    await bench.post(queue, [attention_desc(tag=tag, seq_id=90)])
    dispatched += 1
    ctx, job = await bench.wait_dispatch(dispatched)
    events.send("decoder0", job["job"], EV_ERROR, ST_DECODE)
    for _ in range(10):
        await FallingEdge(dut.clk)
    store.release(ctx)
    await abort_with_event(bench, queue, "finalize", job["job"], EV_OUTPUT_DONE, 20)
    record = await bench.wait_record(tag)
    assert record["status"] == ST_DECODE, f"error before the abort: status {record['status']}, expected {ST_DECODE}"
    dut._log.info("error before the abort kept status %d", record["status"])


@cocotb.test()
async def lost_records_in_abort(dut):
    """Records of an aborted ring lost on the bus: two in a row among the descriptors that the
    abort completes without dispatch, and that of the running job, each with status aborted."""
    await start(dut, seed=25)
    bench = RecordBench(dut)
    await bench.setup()
    apb = bench.apb
    records = bench.records
    queue = 1
    label = f"ring {queue}, records lost in an abort"
    await apb.write(IRQ_STATUS, 0xFF)
    tail_before = await apb.read(CRING_TAIL)
    before = await bench.counters()

    # Run one job, then hold three descriptors on the paused ring
    await bench.post(queue, [attention_desc(tag=0x700, seq_id=60)])
    ctx, job = await bench.wait_dispatch(1)
    await apb.write(ring_reg(queue, "CTRL"), 0x1)
    await bench.post(queue, [attention_desc(tag=0x701 + index, seq_id=61 + index) for index in range(3)])
    for _ in range(100):
        await FallingEdge(dut.clk)

    # Abort with the responses held, so that the held descriptors' records return back to back
    records.lost_addrs = {slot_addr(tail_before + slot) for slot in (1, 2, 3)}
    records.hold = True
    issued = records.aw_taken
    await apb.write(ring_reg(queue, "CTRL"), 0x5)
    await wait_for(dut, lambda: records.aw_taken >= issued + 3, 1000, "records of the held descriptors")
    for _ in range(2 * records.b_latency):
        await FallingEdge(dut.clk)
    records.hold = False
    await wait_for(dut, lambda: len(records.records) >= 3, 500, "record responses")
    cycles = [record["cycle"] for record in records.records]
    assert cycles == list(range(cycles[0], cycles[0] + 3)), f"{label}: responses not back to back: cycles {cycles}"
    assert (await apb.read(ring_reg(queue, "STATUS"))) & 0x4, f"{label}: ABORTING cleared while the job runs"

    # End the running job, whose record is lost too
    bench.store.release(ctx)
    bench.events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    await bench.wait_record(0x700)
    await wait_for(dut, lambda: int(dut.dispatch_job_kill.value) == 0, 50, "job kill to drop")
    burst = records.records
    assert [record["tag"] for record in burst] == [0x701, 0x702, 0x703, 0x700], f"{label}: records {[hex(record['tag']) for record in burst]}"
    assert all(record["status"] == ST_ABORTED for record in burst), f"{label}: statuses {[record['status'] for record in burst]}"
    assert [record["lost"] for record in burst] == [False, True, True, True]
    info = await check_burst(bench, label, queue, burst, before, tail_before)
    assert info == ST_RECORD_LOST | (queue << 8) | (ST_ABORTED << 16), f"{label}: ERR_INFO 0x{info:06x}"

    # Check that the abort is over and that no aborted descriptor was dispatched
    assert await apb.read(ring_reg(queue, "STATUS")) == 0x9, f"{label}: ring still aborting or not paused"
    assert await apb.read(ring_reg(queue, "HEAD")) == 4
    assert len(bench.store.jobs) == 1, f"{label}: an aborted descriptor was dispatched"
    bench.check_addresses()
    dut._log.info("%s: ERR_INFO 0x%06x, three of four records lost, abort ended", label, info)


@cocotb.test()
async def late_query_error(dut):
    """A query read error that returns after the record of its job, as for a job with an empty
    range, leaves the next job in the same table entry alone, unless that job holds the context
    the error names."""
    await start(dut, seed=27)
    bench = RecordBench(dut)
    await bench.setup()
    events = bench.events
    store = bench.store
    commands = bench.commands

    # Finish an attention job, whose query load is still running
    await bench.post(0, [attention_desc(tag=0x7A0, seq_id=80)])
    first_ctx, first = await bench.wait_dispatch(1)
    store.release(first_ctx)
    events.send("finalize", first["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    record = await bench.wait_record(0x7A0)
    assert record["status"] == ST_SUCCESS, f"first job: status {record['status']}"

    # Let a copy take the freed entry, then send the late error of the first job
    await bench.post(0, [dict(opcode=OP_COPY, tag=0x7A1, src_page=1, dst_page=2, k_lines=8, v_lines=8)], layout=CMD_DESC)
    await wait_for(dut, lambda: len(commands.cmds) >= 1, 2000, "copy dispatch")
    copy_job = commands.cmds[0]["job"]
    assert copy_job == first["job"], f"copy in entry {copy_job}, the first job had entry {first['job']}"
    events.send("store", first["job"], EV_ERROR, ST_BUS, first_ctx)
    for _ in range(10):
        await FallingEdge(dut.clk)
    events.send("append", copy_job, EV_COPY_DONE, ST_SUCCESS, COPY_DONE_DATA)
    record = await bench.wait_record(0x7A1)
    assert record["status"] == ST_SUCCESS, f"copy after a late query error: status {record['status']}"
    dut._log.info("late query error of entry %d left the copy in that entry with status %d", copy_job, record["status"])

    # Check that an attention job in the other context ignores it and takes an error of its own
    await bench.post(0, [attention_desc(tag=0x7A2, seq_id=81)])
    ctx, job = await bench.wait_dispatch(2)
    assert job["job"] == first["job"], f"second attention job in entry {job['job']}, expected {first['job']}"
    events.send("store", job["job"], EV_ERROR, ST_BUS, 1 - ctx)
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert int(dut.dispatch_kill.value) == 0, "error naming the other context killed the job"
    events.send("store", job["job"], EV_ERROR, ST_BUS, ctx)
    await wait_for(dut, lambda: (int(dut.dispatch_kill.value) >> ctx) & 1 == 1, 50, "kill of the context")
    store.release(ctx)
    events.send("finalize", job["job"], EV_OUTPUT_DONE, ST_SUCCESS, 0)
    record = await bench.wait_record(0x7A2)
    assert record["status"] == ST_BUS, f"own query error: status {record['status']}, expected {ST_BUS}"
    await wait_for(dut, lambda: int(dut.dispatch_kill.value) == 0, 50, "kill to drop")
    dut._log.info("attention job in context %d ignored an error naming context %d and failed on its own", ctx, 1 - ctx)


@cocotb.test()
async def drain_end_edge(dut):
    """The end of a drain clears DRAINING and sets PAUSE at one edge, so that no read of a
    ring whose drain waits for its last record response finds it neither draining nor paused."""
    await start(dut, seed=29)
    bench = RecordBench(dut)
    await bench.setup()
    apb = bench.apb
    records = bench.records
    queue = 2
    draining_status = 0xA
    paused_status = 0x9

    # Vary the first read against the held response, so that one read falls on each cycle
    for phase in range(3):
        await apb.write(IRQ_STATUS, 0xFF)
        await apb.write(ring_reg(queue, "CTRL"), 0)
        records.hold = True
        issued = records.aw_taken
        await bench.post(queue, [dict(opcode=OP_INVAL_SEQ, tag=0x7C0 + phase, seq_id=90 + phase)])
        await wait_for(dut, lambda: records.aw_taken > issued, 1000, "record of the invalidation")
        await apb.write(ring_reg(queue, "CTRL"), 0x2)
        status = await apb.read(ring_reg(queue, "STATUS"))
        assert status == draining_status, f"phase {phase}: STATUS 0x{status:x} while the drain waits"

        # Return the response and read STATUS back to back
        await FallingEdge(dut.clk)
        records.hold = False
        for _ in range(phase):
            await FallingEdge(dut.clk)
        samples = [await apb.read(ring_reg(queue, "STATUS")) for _ in range(8)]
        ended = samples.index(paused_status) if paused_status in samples else len(samples)
        expected = [draining_status] * ended + [paused_status] * (len(samples) - ended)
        assert samples == expected, f"phase {phase}: STATUS reads {[hex(sample) for sample in samples]}"
        assert ended < len(samples), f"phase {phase}: drain still running after {len(samples)} reads"
        irq_status = await apb.read(IRQ_STATUS)
        assert irq_status & (1 << (4 + queue)), f"phase {phase}: IRQ_STATUS 0x{irq_status:02x} without DRAINED"
        dut._log.info("phase %d: STATUS reads %s", phase, " ".join(f"0x{sample:x}" for sample in samples))
