"""Completion record cases: lost record writes and the abort status against the last write response."""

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
