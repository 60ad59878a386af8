"""Copy and compress commands stopped by bus errors"""

from dataclasses import dataclass

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, frame_span, head_dim_for_build, poll_until, record_write, start_bench

from sk_tb.axi_mem import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from sk_tb.bench import COPY_READ_ID, COPY_WRITE_ID, KV_READ_IDS
from sk_tb.host import IRQ_ERROR, LINE_BYTES, REG_ERR_INFO, REG_ERR_TAG, CompressDescriptor, CopyDescriptor, SlotConfig, Status, to_bf16_bits
from sk_tb.runner import run_cocotb, sim_cases

# Cycles the engine may take after an error handshake before it stops offering addresses
STOP_SLACK = 64
HOLD_CYCLES = 200
FOLLOW_LINES = (40, 24)
COMMAND_RING = 0
ATTENTION_RING = 1
ATTENTION_SLOT = 0
COMPRESS_SLOT = 1
ATTENTION_TOKENS = 1024
RESPONSES = ((RESP_SLVERR, "SLVERR"), (RESP_DECERR, "DECERR"))
FALLBACK = "compress of noise"
POSITIONS = ("first", "middle", "last")

# A failing read beat carries this byte everywhere instead of the source data
ERROR_FILL = 0xA5


@dataclass
class Target:
    position: str
    offset: int
    beat: int
    length: int
    index: int
    count: int
    skip: int

    def describe(self, direction):
        if direction == "write":
            return f"the response of write {self.index + 1} of {self.count}"
        word = "first" if self.beat == 0 else "last" if self.beat == self.length - 1 else "middle"
        return f"the {word} beat of read {self.index + 1} of {self.count}"


def attention_config():
    return SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)


def compress_config():
    return SlotConfig(head_dim=head_dim_for_build(128), group=1, page=64)


def choose_targets(bursts, base):
    """Beats on the bursts at the start, the middle and three quarters of the command, and the last beat of its last burst."""
    count = len(bursts)
    chosen = {"first": (0, 0), "middle": (count // 2, bursts[count // 2].length // 2), "last": (3 * count // 4, bursts[3 * count // 4].length - 1)}
    chosen["end"] = (count - 1, bursts[-1].length - 1)
    targets = {}
    for position, (index, beat) in chosen.items():
        txn = bursts[index]
        address = (txn.addr & ~(LINE_BYTES - 1)) + LINE_BYTES * beat

        # Count earlier bursts on the same line, as the raw pass of a fallback compress reads and writes every line again
        skip = sum(1 for earlier in bursts[:index] if earlier.overlaps(address, address + LINE_BYTES))
        targets[position] = Target(position, address - base, beat, txn.length, index, count, skip)
    return targets


class CommandTrials:
    """Source frames for a copy, a compress and a compress that falls back to raw planes, and a long attention job on the other ring beside every command."""

    def __init__(self, env, bench, rng):
        self.env = env
        self.bench = bench
        self.rng = rng
        self.problems = []
        pages = bench.host.pages
        self.half_lines = (1 << pages.frame_shift) // 2 // LINE_BYTES

        # Fill the attention sequence and the copy and compress sources
        self.seq = bench.host.new_sequence(1, bench.host.slots[ATTENTION_SLOT])
        bench.host.fill_random(self.seq, ATTENTION_TOKENS, rng)
        self.copy_source = pages.alloc()
        start, end = frame_span(bench, self.copy_source)
        bench.host.memory.write(start, rng.integers(0, 256, end - start, dtype=np.uint8).tobytes())
        self.compress_source = pages.alloc()
        config = bench.host.slots[COMPRESS_SLOT]
        for plane in (0, 1):
            values = to_bf16_bits(rng.standard_normal(config.page * config.head_dim))
            bench.host.memory.write_array(pages.plane_address(self.compress_source, plane), values)

        # Give the fallback source random bit patterns without NaN or infinity, which no Rice stream shortens
        self.noise_source = pages.alloc()
        for plane in (0, 1):
            noise = rng.integers(0, 1 << 16, size=config.page * config.head_dim, dtype=np.uint16) & np.uint16(0xBFFF)
            bench.host.memory.write_array(pages.plane_address(self.noise_source, plane), noise)

    def problem(self, text):
        self.bench.log.error("%s", text)
        self.problems.append(text)

    # Commands

    def source(self, kind):
        return {"copy": self.copy_source, "compress": self.compress_source, FALLBACK: self.noise_source}[kind]

    def descriptor(self, kind, target_frame):
        tag = self.bench.host.take_tag()
        if kind == "copy":
            return CopyDescriptor(tag=tag, src_page=self.copy_source, dst_page=target_frame, k_lines=self.half_lines, v_lines=self.half_lines)
        return CompressDescriptor(tag=tag, slot=COMPRESS_SLOT, generation=self.bench.host.generations[COMPRESS_SLOT], src_page=self.source(kind), dst_page=target_frame)

    def side(self, direction, kind, target_frame):
        """Port, ID and frame of the command's reads or writes."""
        if direction == "read":
            return self.env.mem.r1, COPY_READ_ID, self.source(kind)
        return self.env.mem.w, COPY_WRITE_ID, target_frame

    def bursts(self, port, ident, frame, since):
        start, end = frame_span(self.bench, frame)
        found = [txn for txn in port.log if txn.id == ident and txn.issue_cycle >= since and txn.overlaps(start, end)]
        return sorted(found, key=lambda txn: txn.issue_cycle)

    def kv_reads(self, since):
        return [txn for port in (self.env.mem.r0, self.env.mem.r1) for txn in port.log if txn.id in KV_READ_IDS and txn.issue_cycle >= since]

    async def alone(self, descriptor, label):
        """Run one command with nothing beside it and require success, so that its destination is compared bit for bit."""
        job = await self.bench.submit(COMMAND_RING, descriptor, label=label)
        self.bench.expect_status(job, Status.SUCCESS)
        await self.bench.wait(jobs=[job])
        if job.record.status != Status.SUCCESS:
            self.problem(f"{job.label}: {job.record.status_name}")
        return job

    async def short_copy(self, label):
        k_lines, v_lines = FOLLOW_LINES
        descriptor = CopyDescriptor(tag=self.bench.host.take_tag(), src_page=self.copy_source, dst_page=self.bench.host.pages.alloc(), k_lines=k_lines, v_lines=v_lines)
        await self.alone(descriptor, f"copy of {k_lines} K and {v_lines} V lines after the {label}")

    async def follow(self, kind, label):
        """Run a short copy, and after a compress also a compress, whose destinations must hold none of the failed command's beats."""

        # Leave the copy after a raw fallback to its own case, so that a failure there does not hide the other trials
        if kind != FALLBACK:
            await self.short_copy(label)
        if kind != "copy":
            await self.alone(self.descriptor(kind, self.bench.host.pages.alloc()), f"{kind} after the {label}")

    async def run(self, kind, label, target_frame=None, failing=False):
        """Start the attention job, then the command once the attention reads KV; return both jobs and the destination frame."""
        bench = self.bench
        if target_frame is None:
            target_frame = bench.host.pages.alloc()
        descriptor = bench.attention(self.seq, ATTENTION_SLOT, self.rng, qtok=1, start=0, end=self.seq.length)
        attention = await bench.submit(ATTENTION_RING, descriptor, label=f"attention beside the {label}")
        bench.expect_status(attention, Status.SUCCESS)
        await poll_until(bench, lambda: self.kv_reads(attention.submitted), every=4, what=f"the KV reads of {attention.label}")
        job = await bench.submit(COMMAND_RING, self.descriptor(kind, target_frame), label=label)
        bench.expect_status(job, Status.SUCCESS)
        if failing:
            job.result = bench.engine.command_failed(job.result)
        await bench.wait(jobs=[job, attention])
        if attention.record.status != Status.SUCCESS:
            self.problem(f"{attention.label}: {attention.record.status_name}")
        return job, attention, target_frame

    async def probe(self, kind, direction):
        """Run the command cleanly and return the target beats on its reads or writes."""
        print(f"{kind}: clean run for the {direction} bursts", flush=True)
        job, _, target_frame = await self.run(kind, f"clean {kind} for the {direction} bursts")
        if job.record.status != Status.SUCCESS:
            raise AssertionError(f"{job.label}: {job.record.status_name}, so the bursts cannot be taken from it")
        port, ident, frame = self.side(direction, kind, target_frame)
        bursts = self.bursts(port, ident, frame, job.submitted)
        self.bench.log.info("%s %s bursts of the clean run: %s", kind, direction, ", ".join(f"0x{txn.addr:x}x{txn.length}" for txn in bursts))
        if len(bursts) < 4:
            raise AssertionError(f"{job.label}: {len(bursts)} {direction} bursts, too few to place the errors apart")
        return choose_targets(bursts, frame_span(self.bench, frame)[0])

    # Trials

    async def sweep(self, kind, direction):
        targets = await self.probe(kind, direction)
        for position in POSITIONS:
            for resp, name in RESPONSES:
                await self.trial(kind, direction, targets[position], resp)
        await self.clean(kind)

    async def clean(self, kind):
        job, _, _ = await self.run(kind, f"clean {kind} after the errors")
        if job.record.status != Status.SUCCESS:
            self.problem(f"{job.label}: {job.record.status_name}")

    async def hold_ready(self, direction, error):
        """Hold AWREADY, or ARREADY of R1, low from the failing burst's address handshake until HOLD_CYCLES after its error."""
        port = self.env.mem.w if direction == "write" else self.env.mem.r1
        setting = "awready_stall" if direction == "write" else "arready_stall"

        def failing():
            return next((txn for txn in reversed(port.log) if any(entry is error for entry in txn.failing)), None)

        while failing() is None:
            await self.env.cycles(1)
        txn = failing()
        saved = getattr(port.config, setting)
        setattr(port.config, setting, 1.0)
        while not (txn.error_beats if direction == "read" else txn.done_cycle is not None):
            await self.env.cycles(1)
        await self.env.cycles(HOLD_CYCLES)
        setattr(port.config, setting, saved)
        self.bench.log.info("%s held from the address of %s until cycle %d", "AWREADY" if direction == "write" else "ARREADY of r1", txn, self.env.cycle)

    async def arm(self, kind, direction, target, resp, target_frame, armed, hold):
        """Arm the error once the target line's earlier bursts are accepted, then hold READY if asked."""
        port, ident, frame = self.side(direction, kind, target_frame)
        address = frame_span(self.bench, frame)[0] + target.offset
        since = self.env.cycle
        while len([txn for txn in port.log if txn.id == ident and txn.issue_cycle >= since and txn.overlaps(address, address + LINE_BYTES)]) < target.skip:
            await self.env.cycles(1)

        # Fail the beat that touches the line on a read, the whole burst on a write
        if direction == "read":
            error = self.env.mem.inject_error(address, LINE_BYTES, write=False, port="r1", ids={ident}, bursts=1, resp=resp, fill=ERROR_FILL)
        else:
            error = self.env.mem.inject_error(address, LINE_BYTES, read=False, port="w", ids={ident}, bursts=1, resp=resp)
        armed.append(error)
        if hold:
            await self.hold_ready(direction, error)

    async def trial(self, kind, direction, target, resp, hold=False):
        """Fail one beat of the command's reads or one burst of its writes, then check how the command stopped."""
        bench = self.bench
        name = dict(RESPONSES)[resp]
        label = f"{kind} with {name} on {target.describe(direction)}"
        if hold:
            label += f", {'AWREADY' if direction == 'write' else 'ARREADY'} held low"

        target_frame = bench.host.pages.alloc()
        armed = []
        task = cocotb.start_soon(self.arm(kind, direction, target, resp, target_frame, armed, hold))
        bench.host.irq_seen = 0
        mark = len(bench.host.records)
        job, attention, _ = await self.run(kind, label, target_frame, failing=True)
        for error in armed:
            self.env.mem.remove_error(error)
        if not task.done():
            task.cancel()
            raise AssertionError(f"{label}: the command completed before its error was armed or before the ready hold ended")
        await self.check_trial(label, job, attention, kind, direction, target, resp, target_frame, mark)
        await self.follow(kind, label)

    async def check_trial(self, label, job, attention, kind, direction, target, resp, target_frame, mark):
        bench = self.bench
        reads = self.bursts(*self.side("read", kind, target_frame), job.submitted)
        writes = self.bursts(*self.side("write", kind, target_frame), job.submitted)
        mine = reads if direction == "read" else writes
        failed = [txn for txn in mine if txn.resp != RESP_OKAY]

        # Require the error on the intended beat
        if len(failed) != 1:
            self.problem(f"{label}: {len(failed)} failed {direction} bursts, expected one, so the case was not produced")
            return
        hit = failed[0]
        if hit.resp != resp:
            self.problem(f"{label}: {hit} answered resp {hit.resp}, expected {resp}")
        if mine.index(hit) != target.index:
            self.problem(f"{label}: the error hit {direction} {mine.index(hit) + 1} of {len(mine)}, so the case was not produced")
        if direction == "read":
            expected = (target.offset + frame_span(bench, self.source(kind))[0] - (hit.addr & ~(LINE_BYTES - 1))) // LINE_BYTES
            if [beat for beat, _ in hit.error_beats] != [expected] or hit.length != target.length:
                self.problem(f"{label}: error beats {hit.error_beats} of {hit}, expected beat {target.beat} of {target.length}")
            error_cycle = hit.error_beats[0][1]
        else:
            error_cycle = hit.done_cycle
        if target.position == "end" and hit is not mine[-1]:
            self.problem(f"{label}: the failed burst {hit} is not the last {direction} burst of the command, last {mine[-1]}")
        if error_cycle is None:
            self.problem(f"{label}: the failed burst {hit} never ended")
            return

        # Require no address offered later than the slack after the error handshake
        every = reads + writes
        offered = [txn for txn in every if txn.valid_cycle > error_cycle]
        accepted = [txn for txn in every if txn.issue_cycle > error_cycle]
        late = [txn for txn in offered if txn.valid_cycle > error_cycle + STOP_SLACK]
        if late:
            listed = "; ".join(f"{txn} offered at +{txn.valid_cycle - error_cycle}" for txn in late[:4])
            self.problem(f"{label}: {len(late)} bursts offered more than {STOP_SLACK} cycles after the error handshake at cycle {error_cycle} ({len(offered)} after it in all): {listed}")

        # Require every issued write to get its W beats and response
        open_writes = [txn for txn in writes if txn.done_cycle is None]
        if open_writes:
            self.problem(f"{label}: {len(open_writes)} write bursts without all W beats or without a response, first {open_writes[0]}")
        open_reads = [txn for txn in reads if txn.done_cycle is None]
        if open_reads:
            self.problem(f"{label}: {len(open_reads)} read bursts without their last beat, first {open_reads[0]}")

        # Require one bus error record, written after the last response
        records = [record for record in bench.host.records[mark:] if (record.queue, record.ring_index) == (job.queue, job.index)]
        if len(records) != 1 or records[0].status != Status.BUS_ERROR or records[0].tag != job.tag:
            self.problem(f"{label}: records {[str(record) for record in records]}, expected one with tag {job.tag} and BUS_ERROR")
        record = record_write(bench, job)
        last_response = max((txn.done_cycle for txn in every if txn.done_cycle is not None), default=error_cycle)
        if record.valid_cycle <= last_response:
            self.problem(f"{label}: record offered on AW at cycle {record.valid_cycle}, not after the last response of the command at cycle {last_response}")

        # Require the error registers and interrupt to name the command
        await bench.host.service()
        info = await self.env.apb.read(REG_ERR_INFO)
        ident = await self.env.apb.read(REG_ERR_TAG)
        if info & 0x3FF != int(Status.BUS_ERROR) | (job.queue << 8) or ident & 0xFFFF != job.tag:
            self.problem(f"{label}: ERR_INFO 0x{info:x} and ERR_TAG {ident}, expected status 7 on queue {job.queue} and tag {job.tag}")
        if not bench.host.irq_seen & IRQ_ERROR:
            self.problem(f"{label}: no ERROR interrupt")

        # Require the attention job to run across the error
        first = min(txn.issue_cycle for txn in self.kv_reads(attention.submitted))
        last = record_write(bench, attention).issue_cycle
        if not first < error_cycle < last:
            self.problem(f"{label}: the attention job ran from its first KV read at cycle {first} to its record at cycle {last}, not across the error at cycle {error_cycle}, so the case was not produced")

        delays = ", ".join(f"+{txn.valid_cycle - error_cycle}" for txn in offered)
        print(
            f"{label}: {job.record.status_name.lower()}, error at cycle {error_cycle}, {len(reads)} reads and {len(writes)} writes, "
            f"{len(offered)} offered after the error ({delays or 'none'}), {len(accepted)} accepted after it, "
            f"record offered at +{record.valid_cycle - error_cycle}, attention {attention.record.status_name.lower()}",
            flush=True,
        )

    async def finish(self, what):
        """Collect any late record, then compare every job and the memory with the model."""
        await self.env.cycles(500)
        await self.bench.collect()
        final_check(self.bench, self.problems, what)
        await self.env.finish()


async def start_trials(dut, seed):
    env, bench = await start_bench(dut)
    await bench.program_slot(ATTENTION_SLOT, attention_config())
    await bench.program_slot(COMPRESS_SLOT, compress_config())
    return CommandTrials(env, bench, np.random.default_rng(seed))


@cocotb.test()
async def copy_read_errors(dut):
    trials = await start_trials(dut, 401)
    await trials.sweep("copy", "read")
    await trials.finish("copy read errors")


@cocotb.test()
async def copy_write_errors(dut):
    trials = await start_trials(dut, 402)
    await trials.sweep("copy", "write")
    await trials.finish("copy write errors")


@cocotb.test()
async def compress_read_errors(dut):
    trials = await start_trials(dut, 403)
    await trials.sweep("compress", "read")
    await trials.finish("compress read errors")


@cocotb.test()
async def compress_write_errors(dut):
    trials = await start_trials(dut, 404)
    await trials.sweep("compress", "write")
    await trials.finish("compress write errors")


@cocotb.test()
async def errors_on_the_last_transfer(dut):
    trials = await start_trials(dut, 405)

    # Fail the last read beat and the last write response, where nothing is left to stop
    for rotation, kind in enumerate(("copy", "compress")):
        for turn, direction in enumerate(("read", "write")):
            target = (await trials.probe(kind, direction))["end"]
            await trials.trial(kind, direction, target, RESPONSES[(rotation + turn) % 2][0])
    await trials.finish("errors on the last transfer")


@cocotb.test()
async def errors_with_ready_held(dut):
    trials = await start_trials(dut, 406)

    # Hold AWREADY across a copy write error, then ARREADY across a read error in the V plane of a compress
    target = (await trials.probe("copy", "write"))["first"]
    await trials.trial("copy", "write", target, RESP_SLVERR, hold=True)
    target = (await trials.probe("compress", "read"))["middle"]
    await trials.trial("compress", "read", target, RESP_DECERR, hold=True)
    await trials.finish("errors with ready held")


@cocotb.test()
async def compress_fallback_errors(dut):
    trials = await start_trials(dut, 407)

    # Fail reads and writes of the compressed pass and of the raw pass that follows it
    for turn, direction in enumerate(("read", "write")):
        targets = await trials.probe(FALLBACK, direction)
        for position in POSITIONS:
            await trials.trial(FALLBACK, direction, targets[position], RESPONSES[(turn + POSITIONS.index(position)) % 2][0])
    await trials.finish("errors on a compress that falls back to raw planes")


@cocotb.test()
async def copy_after_raw_fallback(dut):
    trials = await start_trials(dut, 408)

    # Follow a clean compress that falls back to raw planes with a short copy
    await trials.alone(trials.descriptor(FALLBACK, trials.bench.host.pages.alloc()), f"clean {FALLBACK}")
    await trials.short_copy(f"clean {FALLBACK}")

    # Do the same after one whose first read fails
    target = (await trials.probe(FALLBACK, "read"))["first"]
    await trials.trial(FALLBACK, "read", target, RESP_SLVERR)
    await trials.short_copy(f"failed {FALLBACK}")
    await trials.finish("copy after a raw fallback")


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_command_errors(config, case):
    run_cocotb("test_command_errors", config, testcase=case)
