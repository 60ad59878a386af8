"""AXI4 memory models."""

import logging
import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np

PAGE_SHIFT = 12
PAGE_BYTES = 1 << PAGE_SHIFT
PAGE_MASK = PAGE_BYTES - 1
BEAT_BYTES = 64
BEAT_SIZE = 6
BEAT_MASK = BEAT_BYTES - 1
MAX_BURST_BEATS = 64
FULL_STROBE = (1 << BEAT_BYTES) - 1

BURST_INCR = 1
CACHE_MODIFIABLE_BUFFERABLE = 0b0011
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


class AxiProtocolError(AssertionError):
    pass


class SparseMemory:
    """Byte-addressed memory that holds only the 4 KiB pages written so far."""

    def __init__(self, fill=0):
        self.fill = fill
        self.pages = {}

    def _page(self, index):
        page = self.pages.get(index)
        if page is None:
            page = bytearray([self.fill]) * PAGE_BYTES
            self.pages[index] = page
        return page

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            offset = address & PAGE_MASK
            count = min(length, PAGE_BYTES - offset)
            page = self.pages.get(address >> PAGE_SHIFT)
            if page is None:
                out += bytes([self.fill]) * count
            else:
                out += page[offset : offset + count]
            address += count
            length -= count
        return bytes(out)

    def write(self, address, data):
        data = memoryview(bytes(data))
        position = 0
        while position < len(data):
            offset = address & PAGE_MASK
            count = min(len(data) - position, PAGE_BYTES - offset)
            self._page(address >> PAGE_SHIFT)[offset : offset + count] = data[position : position + count]
            address += count
            position += count

    def read_beat(self, address):
        """Return the aligned 64-byte block that holds address as an integer."""
        base = address & ~BEAT_MASK
        page = self.pages.get(base >> PAGE_SHIFT)
        if page is None:
            return int.from_bytes(bytes([self.fill]) * BEAT_BYTES, "little")
        offset = base & PAGE_MASK
        return int.from_bytes(page[offset : offset + BEAT_BYTES], "little")

    def write_beat(self, address, data, strobe=FULL_STROBE):
        base = address & ~BEAT_MASK
        raw = data.to_bytes(BEAT_BYTES, "little")
        page = self._page(base >> PAGE_SHIFT)
        offset = base & PAGE_MASK

        # Copy whole beats in one slice
        if strobe == FULL_STROBE:
            page[offset : offset + BEAT_BYTES] = raw
            return
        for lane in range(BEAT_BYTES):
            if (strobe >> lane) & 1:
                page[offset + lane] = raw[lane]

    def read_u32(self, address):
        return int.from_bytes(self.read(address, 4), "little")

    def read_u64(self, address):
        return int.from_bytes(self.read(address, 8), "little")

    def write_u32(self, address, value):
        self.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))

    def write_u64(self, address, value):
        self.write(address, (value & 0xFFFFFFFFFFFFFFFF).to_bytes(8, "little"))

    def read_array(self, address, dtype, shape):
        dtype = np.dtype(dtype)
        count = int(np.prod(shape))
        raw = self.read(address, count * dtype.itemsize)
        return np.frombuffer(raw, dtype=dtype).reshape(shape).copy()

    def write_array(self, address, array):
        self.write(address, np.ascontiguousarray(array).tobytes())


@dataclass
class Transaction:
    port: str
    kind: str
    id: int
    addr: int
    length: int
    issue_cycle: int
    first_cycle: int | None = None
    done_cycle: int | None = None
    resp: int = RESP_OKAY
    dropped: bool = False
    failing: tuple = ()
    data: bytes | None = None
    first_byte: int | None = None
    valid_cycle: int | None = None
    error_beats: list = field(default_factory=list)

    @property
    def end_addr(self):
        """First byte past the burst."""
        return (self.addr & ~BEAT_MASK) + self.length * BEAT_BYTES

    def overlaps(self, start, end):
        return self.addr < end and start < self.end_addr

    def __str__(self):
        return (
            f"{self.port} {self.kind} id={self.id} addr=0x{self.addr:x} beats={self.length} "
            f"issue={self.issue_cycle} first={self.first_cycle} done={self.done_cycle} resp={self.resp}"
        )


@dataclass(frozen=True)
class Snapshot:
    cycles: int
    beats: int

    def utilisation(self, later):
        cycles = later.cycles - self.cycles
        return (later.beats - self.beats) / cycles if cycles else 0.0


@dataclass
class ReadPortConfig:
    latency: int = 180
    latency_jitter: int = 0
    max_outstanding: int = 32
    arready_stall: float = 0.0
    rvalid_gap: float = 0.0
    interleave: bool = False
    in_order: bool = False
    require_rready: bool = True


@dataclass
class WritePortConfig:
    max_outstanding: int = 32
    awready_stall: float = 0.0
    wready_stall: float = 0.0
    b_latency: int = 8
    b_latency_jitter: int = 0
    bvalid_gap: float = 0.0
    w_ahead_limit: int = 256
    require_bready: bool = True

    # Called with the cycle number, AWREADY stays low in every cycle for which it returns True
    awready_hold: object = None


@dataclass
class ErrorRange:
    start: int
    end: int
    read: bool = True
    write: bool = True
    port: str | None = None
    ids: frozenset | None = None
    bursts: int | None = None
    hits: int = 0
    resp: int = RESP_SLVERR
    fill: int | None = None

    def applies(self, port, kind, ident):
        if self.port is not None and self.port != port:
            return False
        if (kind == "read" and not self.read) or (kind == "write" and not self.write):
            return False
        return self.ids is None or ident in self.ids


@dataclass
class DelayRange:
    start: int
    end: int
    cycles: int
    read: bool = True
    write: bool = True
    port: str | None = None
    hold: object = None


@dataclass
class FreedRange:
    start: int
    end: int
    since: int
    label: str
    ignore: frozenset = frozenset()

    def covers(self, txn):
        return (txn.port, txn.id) not in self.ignore and txn.overlaps(self.start, self.end)


@dataclass
class _ReadBurst:
    txn: Transaction
    ready_cycle: int
    beat: int = 0
    holds: list = field(default_factory=list)


@dataclass
class _WriteBurst:
    txn: Transaction
    beats: list = field(default_factory=list)
    ready_cycle: int = 0
    applied: bool = False
    holds: list = field(default_factory=list)


class _Port:
    """Signal access and checks shared by the read and write ports."""

    def __init__(self, name, dut, prefix, system, seed):
        self.name = name
        self.dut = dut
        self.prefix = prefix
        self.system = system
        self.rng = random.Random(f"{seed}:{name}")
        self.log = []
        self.cycles = 0
        self.beats = 0
        self._driven = {}
        self._pending = {}

    def _signal(self, suffix):
        return getattr(self.dut, f"{self.prefix}_{suffix}")

    def _set(self, handle, value):
        self._pending[handle] = value

    def drive(self):
        for handle, value in self._pending.items():
            if self._driven.get(handle) != value:
                handle.value = value
                self._driven[handle] = value
        self._pending.clear()

    def _fail(self, cycle, message):
        text = f"{self.name} cycle {cycle}: {message}"
        self.system.logger.error(text)
        self.system.failures.append(text)
        raise AxiProtocolError(text)

    def _fields(self, cycle, channel, handles):
        """Values of a channel's fields, failing on a bit that is X or Z while its VALID is high."""
        values = []
        for handle in handles:
            value = handle.value
            if not getattr(value, "is_resolvable", True):
                self._fail(cycle, f"{channel} field {getattr(handle, '_name', handle)} is {value} while {channel}VALID is high")
            values.append(int(value))
        return tuple(values)

    def _check_address(self, cycle, channel, txn, size, burst, lock, cache, prot):
        if burst != BURST_INCR:
            self._fail(cycle, f"{channel} burst type {burst} is not INCR ({txn})")
        if size != BEAT_SIZE:
            self._fail(cycle, f"{channel} size {size} is not 6 ({txn})")
        if txn.length > MAX_BURST_BEATS:
            self._fail(cycle, f"{channel} length {txn.length} beats is over {MAX_BURST_BEATS} ({txn})")
        if (txn.addr >> PAGE_SHIFT) != ((txn.end_addr - 1) >> PAGE_SHIFT):
            self._fail(cycle, f"{channel} burst crosses a 4 KiB boundary ({txn})")
        if self.system.strict_attributes and (lock != 0 or cache != CACHE_MODIFIABLE_BUFFERABLE or prot != 0):
            self._fail(cycle, f"{channel} lock={lock} cache={cache:#06b} prot={prot:#05b} ({txn})")

    def snapshot(self):
        return Snapshot(self.cycles, self.beats)

    def utilisation(self, first=0):
        """R beats divided by the cycles from the first address handshake to the last beat, over log[first:]."""
        done = [txn for txn in self.log[first:] if txn.done_cycle is not None]
        if not done:
            return 0.0
        start = min(txn.issue_cycle for txn in self.log[first:])
        end = max(txn.done_cycle for txn in done)
        beats = sum(txn.length for txn in done)
        return beats / max(1, end - start)

    def utilisation_since(self, snapshot):
        return snapshot.utilisation(self.snapshot())

    def transactions(self, start=None, end=None, ids=None, kind=None):
        """Logged transactions, optionally only those touching [start, end) or with one of ids."""
        found = []
        for txn in self.log:
            if kind is not None and txn.kind != kind:
                continue
            if ids is not None and txn.id not in ids:
                continue
            if start is not None and not txn.overlaps(start, end):
                continue
            found.append(txn)
        return found


class AxiReadPort(_Port):
    """Slave for one AXI4 read port with latency, reordering across IDs and backpressure."""

    def __init__(self, name, dut, prefix, system, config, seed):
        super().__init__(name, dut, prefix, system, seed)
        self.config = config
        self.arvalid = self._signal("arvalid")
        self.arready = self._signal("arready")
        self.ar_fields = [self._signal(s) for s in ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot")]
        self.rid = self._signal("rid")
        self.rdata = self._signal("rdata")
        self.rresp = self._signal("rresp")
        self.rlast = self._signal("rlast")
        self.rvalid = self._signal("rvalid")
        self.rready = self._signal("rready")
        self.queues = {}
        self.outstanding = 0
        self._active = None
        self._ar_hold = None
        self._ar_since = None
        self._arready_out = 0
        self._rvalid_out = 0
        self._beat_out = None
        self._idle_outputs()
        self.drive()

    def _idle_outputs(self):
        self._arready_out = 0
        self._rvalid_out = 0
        self._beat_out = None
        self._set(self.arready, 0)
        self._set(self.rvalid, 0)
        self._set(self.rlast, 0)

    def reset(self):
        for queue in self.queues.values():
            for burst in queue:
                burst.txn.dropped = True
        self.queues.clear()
        self.outstanding = 0
        self._active = None
        self._ar_hold = None
        self._idle_outputs()

    def busy(self):
        return self.outstanding > 0

    def sample(self, cycle, reset_low, reset_settled):
        arvalid = int(self.arvalid.value)
        rready = int(self.rready.value)

        # Check quiet outputs in reset
        if reset_low:
            if reset_settled and (arvalid or rready):
                self._fail(cycle, f"ARVALID={arvalid} RREADY={rready} while rst_n is low")
            self.reset()
            return
        self.cycles += 1

        # Accept the address, comparing a waiting payload only at its first cycle and at the handshake
        if self._ar_hold is not None and not arvalid:
            self._fail(cycle, f"ARVALID dropped before ARREADY (held {self._ar_hold})")
        if arvalid and (self._arready_out or self._ar_hold is None):
            payload = self._fields(cycle, "AR", self.ar_fields)
            if self._ar_hold is not None and payload != self._ar_hold:
                self._fail(cycle, f"AR payload changed while waiting: {self._ar_hold} -> {payload}")
            if self._arready_out:
                self._accept(cycle, payload, cycle if self._ar_hold is None else self._ar_since)
                self._ar_hold = None
            else:
                self._ar_hold = payload
                self._ar_since = cycle
        elif not arvalid:
            self._ar_hold = None

        # Retire the offered beat
        if self._rvalid_out:
            if rready:
                self._retire(cycle)
            elif self.config.require_rready:
                self._fail(cycle, "RREADY low while RVALID is high")

        self._plan(cycle + 1)

    def _accept(self, cycle, payload, valid_cycle):
        ident, addr, length, size, burst, lock, cache, prot = payload
        txn = Transaction(self.name, "read", ident, addr, length + 1, cycle, valid_cycle=valid_cycle)
        self._check_address(cycle, "AR", txn, size, burst, lock, cache, prot)
        if self.outstanding >= self.config.max_outstanding:
            self._fail(cycle, "read accepted beyond the outstanding limit")
        delay = self.config.latency + self.system.extra_delay(self.name, "read", txn.addr, txn.end_addr)
        if self.config.latency_jitter:
            delay += self.rng.randint(0, self.config.latency_jitter)
        self.system.check_freed(self, txn)
        txn.failing = self.system.take_errors(self.name, "read", txn)
        holds = self.system.holds(self.name, "read", txn.addr, txn.end_addr)
        self.queues.setdefault(ident, deque()).append(_ReadBurst(txn, cycle + delay, holds=holds))
        self.outstanding += 1
        self.log.append(txn)
        self.system.logger.debug("%s accepted %s", self.name, txn)

    def _retire(self, cycle):
        burst = self._beat_out
        txn = burst.txn
        self.beats += 1
        if burst.beat == 0:
            txn.first_cycle = cycle
        burst.beat += 1
        if burst.beat == txn.length:
            txn.done_cycle = cycle
            self.queues[txn.id].popleft()
            self.outstanding -= 1
            self._active = None
        self._rvalid_out = 0
        self._beat_out = None

    def _eligible(self, cycle):
        return [queue[0] for queue in self.queues.values() if queue and queue[0].ready_cycle <= cycle and not any(hold(cycle) for hold in queue[0].holds)]

    def _plan(self, cycle):
        config = self.config
        arready = int(self.outstanding < config.max_outstanding and (config.arready_stall == 0 or self.rng.random() >= config.arready_stall))
        self._arready_out = arready
        self._set(self.arready, arready)

        # Hold an offered beat until it is taken
        if self._rvalid_out:
            return

        burst = None
        if self._active is not None and not config.interleave:
            burst = self._active
        elif self.outstanding:
            eligible = self._eligible(cycle)
            if eligible and config.in_order:
                burst = min(eligible, key=lambda candidate: candidate.txn.issue_cycle)
            elif eligible:
                burst = eligible[0] if len(eligible) == 1 else self.rng.choice(eligible)
        if burst is not None and config.rvalid_gap and self.rng.random() < config.rvalid_gap:
            burst = None
        if burst is None:
            self._set(self.rvalid, 0)
            self._set(self.rlast, 0)
            return

        # Offer the next beat of the chosen burst
        self._active = burst
        txn = burst.txn
        address = (txn.addr & ~BEAT_MASK) + burst.beat * BEAT_BYTES
        entry = self.system.error_entry(self.name, "read", address, address + BEAT_BYTES, txn.id)
        entry = entry or next((counted for counted in txn.failing if counted.start < address + BEAT_BYTES and address < counted.end), None)
        resp = RESP_OKAY if entry is None else entry.resp
        data = self.system.memory.read_beat(address)
        if entry is not None:
            txn.resp = resp
            txn.error_beats.append((burst.beat, cycle))
            if entry.fill is not None:
                data = int.from_bytes(bytes([entry.fill]) * BEAT_BYTES, "little")
        self._rvalid_out = 1
        self._beat_out = burst
        self._set(self.rvalid, 1)
        self._set(self.rid, txn.id)
        self._set(self.rdata, data)
        self._set(self.rresp, resp)
        self._set(self.rlast, int(burst.beat == txn.length - 1))


class AxiWritePort(_Port):
    """Slave for the AXI4 write port with backpressure, B delay and reordering across IDs."""

    def __init__(self, name, dut, prefix, system, config, seed):
        super().__init__(name, dut, prefix, system, seed)
        self.config = config
        self.awvalid = self._signal("awvalid")
        self.awready = self._signal("awready")
        self.aw_fields = [self._signal(s) for s in ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot")]
        self.wdata = self._signal("wdata")
        self.wstrb = self._signal("wstrb")
        self.wlast = self._signal("wlast")
        self.wvalid = self._signal("wvalid")
        self.wready = self._signal("wready")
        self.bid = self._signal("bid")
        self.bresp = self._signal("bresp")
        self.bvalid = self._signal("bvalid")
        self.bready = self._signal("bready")
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queues = {}
        self.outstanding = 0
        self.responses = 0
        self.hold_w_ids = set()
        self.hold_b_ids = set()
        self._aw_hold = None
        self._aw_since = None
        self._w_hold = None
        self._awready_out = 0
        self._wready_out = 0
        self._bvalid_out = 0
        self._b_out = None
        self._idle_outputs()
        self.drive()

    def _idle_outputs(self):
        self._awready_out = 0
        self._wready_out = 0
        self._bvalid_out = 0
        self._b_out = None
        self._set(self.awready, 0)
        self._set(self.wready, 0)
        self._set(self.bvalid, 0)

    def reset(self):
        for burst in self.aw_queue:
            burst.txn.dropped = True
        for queue in self.b_queues.values():
            for burst in queue:
                burst.txn.dropped = True
        self.aw_queue.clear()
        self.w_beats.clear()
        self.b_queues.clear()
        self.outstanding = 0
        self._aw_hold = None
        self._w_hold = None
        self._idle_outputs()

    def busy(self):
        return self.outstanding > 0 or bool(self.w_beats)

    def sample(self, cycle, reset_low, reset_settled):
        awvalid = int(self.awvalid.value)
        wvalid = int(self.wvalid.value)
        bready = int(self.bready.value)

        # Check quiet outputs in reset
        if reset_low:
            if reset_settled and (awvalid or wvalid or bready):
                self._fail(cycle, f"AWVALID={awvalid} WVALID={wvalid} BREADY={bready} while rst_n is low")
            self.reset()
            return
        self.cycles += 1

        # Accept the address
        if self._aw_hold is not None and not awvalid:
            self._fail(cycle, f"AWVALID dropped before AWREADY (held {self._aw_hold})")
        if awvalid and (self._awready_out or self._aw_hold is None):
            payload = self._fields(cycle, "AW", self.aw_fields)
            if self._aw_hold is not None and payload != self._aw_hold:
                self._fail(cycle, f"AW payload changed while waiting: {self._aw_hold} -> {payload}")
            if self._awready_out:
                self._accept(cycle, payload, cycle if self._aw_hold is None else self._aw_since)
                self._aw_hold = None
            else:
                self._aw_hold = payload
                self._aw_since = cycle
        elif not awvalid:
            self._aw_hold = None

        # Accept a data beat
        if self._w_hold is not None and not wvalid:
            self._fail(cycle, "WVALID dropped before WREADY")
        if wvalid and (self._wready_out or self._w_hold is None):
            beat = self._fields(cycle, "W", (self.wdata, self.wstrb, self.wlast))
            if self._w_hold is not None and beat != self._w_hold:
                self._fail(cycle, "W data, strobe or last changed while waiting for WREADY")
            if self._wready_out:
                self.w_beats.append(beat + (cycle,))
                self.beats += 1
                self._w_hold = None
            else:
                self._w_hold = beat
        elif not wvalid:
            self._w_hold = None
        self._match(cycle)

        # Retire the offered response
        if self._bvalid_out and not bready and self.config.require_bready:
            self._fail(cycle, "BREADY low while BVALID is high")
        if self._bvalid_out and bready:
            burst = self._b_out
            burst.txn.done_cycle = cycle
            self.b_queues[burst.txn.id].popleft()
            self.outstanding -= 1
            self.responses += 1
            self._bvalid_out = 0
            self._b_out = None

        self._plan(cycle + 1)

    def _accept(self, cycle, payload, valid_cycle):
        ident, addr, length, size, burst, lock, cache, prot = payload
        txn = Transaction(self.name, "write", ident, addr, length + 1, cycle, valid_cycle=valid_cycle)
        self._check_address(cycle, "AW", txn, size, burst, lock, cache, prot)
        if self.outstanding >= self.config.max_outstanding:
            self._fail(cycle, "write accepted beyond the outstanding limit")
        txn.failing = self.system.take_errors(self.name, "write", txn)
        self.aw_queue.append(_WriteBurst(txn))
        self.outstanding += 1
        self.log.append(txn)
        self.system.logger.debug("%s accepted %s", self.name, txn)

    def _match(self, cycle):
        while self.aw_queue and self.w_beats:
            burst = self.aw_queue[0]
            txn = burst.txn
            data, strobe, last, beat_cycle = self.w_beats.popleft()
            index = len(burst.beats)
            if last != int(index == txn.length - 1):
                self._fail(cycle, f"WLAST={last} on beat {index} of {txn.length} ({txn})")
            offset = txn.addr & BEAT_MASK
            if index == 0 and offset and strobe & ((1 << offset) - 1):
                self._fail(cycle, f"strobe 0x{strobe:016x} enables bytes below the start address ({txn})")
            if index == 0:
                txn.first_cycle = beat_cycle
                txn.first_byte = (txn.addr & ~BEAT_MASK) + ((strobe & -strobe).bit_length() - 1 if strobe else offset)
            burst.beats.append((data, strobe))
            if last:
                self.aw_queue.popleft()
                delay = self.config.b_latency + self.system.extra_delay(self.name, "write", txn.addr, txn.end_addr)
                if self.config.b_latency_jitter:
                    delay += self.rng.randint(0, self.config.b_latency_jitter)
                burst.ready_cycle = cycle + delay
                burst.holds = self.system.holds(self.name, "write", txn.addr, txn.end_addr)
                self.b_queues.setdefault(txn.id, deque()).append(burst)

    def waiting_address(self):
        """(ID, address, beats, first cycle) of an address offered on AW and not yet accepted, or None."""
        if self._aw_hold is None:
            return None
        ident, addr, length = self._aw_hold[:3]
        return ident, addr, length + 1, self._aw_since

    def _w_held(self):
        """Refuse W beats for a held ID, and W beats ahead of their address while any ID is held."""
        if not self.hold_w_ids:
            return False
        pending = len(self.w_beats)
        for burst in self.aw_queue:
            owed = burst.txn.length - len(burst.beats)
            if pending < owed:
                return burst.txn.id in self.hold_w_ids
            pending -= owed
        return True

    def _apply(self, burst):
        txn = burst.txn
        base = txn.addr & ~BEAT_MASK
        # Keep the data of a failed write by its first written byte, so that a reader can still see what was sent
        strobe = burst.beats[0][1]
        first = base + (strobe & -strobe).bit_length() - 1 if strobe else txn.addr
        resp = txn.failing[0].resp if txn.failing else self.system.error_at(self.name, "write", txn.addr, txn.end_addr, txn.id)
        if resp:
            txn.resp = resp
            txn.data = b"".join(data.to_bytes(BEAT_BYTES, "little") for data, _ in burst.beats)[first - base :]
            self.system.failed_writes[first] = txn
            return
        self.system.failed_writes.pop(first, None)
        for index, (data, strobe) in enumerate(burst.beats):
            self.system.memory.write_beat(base + index * BEAT_BYTES, data, strobe)

    def _plan(self, cycle):
        config = self.config
        awready = int(self.outstanding < config.max_outstanding and (config.awready_stall == 0 or self.rng.random() >= config.awready_stall))
        if config.awready_hold is not None and config.awready_hold(cycle):
            awready = 0
        wready = int(
            len(self.w_beats) < config.w_ahead_limit
            and not self._w_held()
            and (config.wready_stall == 0 or self.rng.random() >= config.wready_stall)
        )
        self._awready_out = awready
        self._wready_out = wready
        self._set(self.awready, awready)
        self._set(self.wready, wready)

        # Hold an offered response until it is taken
        if self._bvalid_out:
            return

        eligible = [
            queue[0]
            for ident, queue in self.b_queues.items()
            if queue and queue[0].ready_cycle <= cycle and ident not in self.hold_b_ids and not any(hold(cycle) for hold in queue[0].holds)
        ]
        burst = None
        if eligible:
            burst = eligible[0] if len(eligible) == 1 else self.rng.choice(eligible)
        if burst is not None and config.bvalid_gap and self.rng.random() < config.bvalid_gap:
            burst = None
        if burst is None:
            self._set(self.bvalid, 0)
            return

        # Commit the data when the response is first offered
        if not burst.applied:
            self._apply(burst)
            burst.applied = True
        self._bvalid_out = 1
        self._b_out = burst
        self._set(self.bvalid, 1)
        self._set(self.bid, burst.txn.id)
        self._set(self.bresp, burst.txn.resp)


class AxiMemorySystem:
    """Shared memory behind read ports r0 and r1 and write port w of sk_top."""

    def __init__(self, dut, seed=1, memory=None, read_config=None, write_config=None, clock=None, reset=None, strict_attributes=True):
        self.dut = dut
        self.memory = memory if memory is not None else SparseMemory()
        self.clock = clock if clock is not None else dut.clk
        self.reset_signal = reset if reset is not None else dut.rst_n
        self.logger = logging.getLogger("sk_tb.axi_mem")
        self.strict_attributes = strict_attributes
        self.errors = []
        self.failed_writes = {}
        self.delays = []
        self.freed = []
        self.failures = []
        self.cycle = 0
        self._reset_low_before = False
        self._task = None
        read_config = read_config if read_config is not None else ReadPortConfig()
        write_config = write_config if write_config is not None else WritePortConfig()
        self.r0 = AxiReadPort("r0", dut, "axi_r0", self, read_config, seed)
        self.r1 = AxiReadPort("r1", dut, "axi_r1", self, ReadPortConfig(**vars(read_config)), seed)
        self.w = AxiWritePort("w", dut, "axi_w", self, write_config, seed)
        self.ports = (self.r0, self.r1, self.w)

    def start(self):
        import cocotb

        if self._task is None:
            self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge

        edge = RisingEdge(self.clock)
        settled = ReadOnly()
        while True:
            await edge
            self.drive()
            await settled
            self.sample()

    def drive(self):
        for port in self.ports:
            port.drive()

    def sample(self):
        reset_low = not int(self.reset_signal.value)
        for port in self.ports:
            port.sample(self.cycle, reset_low, reset_low and self._reset_low_before)
        self._reset_low_before = reset_low
        self.cycle += 1

    def configure_reads(self, **changes):
        """Change the same read settings on both read ports."""
        for port in (self.r0, self.r1):
            for key, value in changes.items():
                if not hasattr(port.config, key):
                    raise AttributeError(f"ReadPortConfig has no setting {key}")
                setattr(port.config, key, value)

    def configure_writes(self, **changes):
        for key, value in changes.items():
            if not hasattr(self.w.config, key):
                raise AttributeError(f"WritePortConfig has no setting {key}")
            setattr(self.w.config, key, value)

    def add_delay(self, start, length, cycles, read=True, write=True, port=None, hold=None):
        """Add cycles of latency to every burst that touches [start, start + length).

        hold, if given, is called with the cycle number, and the read data of such a
        burst waits, on top of the cycles, for as long as it returns True. For a write
        burst the hold is taken when its last beat arrives and holds the B response.
        """
        entry = DelayRange(start, start + length, cycles, read, write, port, hold)
        self.delays.append(entry)
        return entry

    def clear_delays(self):
        self.delays.clear()

    def extra_delay(self, port, kind, start, end):
        extra = 0
        for entry in self.delays:
            if entry.port is not None and entry.port != port:
                continue
            if (kind == "read" and not entry.read) or (kind == "write" and not entry.write):
                continue
            if start < entry.end and entry.start < end:
                extra = max(extra, entry.cycles)
        return extra

    def holds(self, port, kind, start, end):
        """Hold conditions of the delays that apply to a new burst."""
        found = []
        for entry in self.delays:
            if entry.hold is None or (entry.port is not None and entry.port != port):
                continue
            if (kind == "read" and not entry.read) or (kind == "write" and not entry.write):
                continue
            if start < entry.end and entry.start < end:
                found.append(entry.hold)
        return found

    def hold_writes(self, ids, data=True, responses=False):
        """Hold W beats (data) or B responses (responses) of the given write IDs until released."""
        if data:
            self.w.hold_w_ids |= set(ids)
        if responses:
            self.w.hold_b_ids |= set(ids)

    def release_writes(self):
        self.w.hold_w_ids.clear()
        self.w.hold_b_ids.clear()

    def inject_error(self, start, length, read=True, write=True, port=None, ids=None, bursts=None, resp=RESP_SLVERR, fill=None):
        """Answer SLVERR, or resp, for every beat that touches [start, start + length).

        ids limits the error to bursts of those IDs. With bursts set, only that many
        bursts fail, the first ones accepted after this call, and then the range is spent.
        A read burst fails only on the beats that touch the range, a write burst as a whole.
        With fill set, a failing read beat carries that byte value in every byte instead of the memory's data.
        """
        entry = ErrorRange(start, start + length, read, write, port, None if ids is None else frozenset(ids), bursts, resp=resp, fill=fill)
        self.errors.append(entry)
        return entry

    def take_errors(self, port, kind, txn):
        """Counted ranges that a newly accepted burst uses up."""
        taken = []
        for entry in self.errors:
            if entry.bursts is None or entry.hits >= entry.bursts:
                continue
            if entry.applies(port, kind, txn.id) and txn.overlaps(entry.start, entry.end):
                entry.hits += 1
                taken.append(entry)
        return tuple(taken)

    def clear_errors(self):
        self.errors.clear()

    def remove_error(self, entry):
        if entry in self.errors:
            self.errors.remove(entry)

    def error_entry(self, port, kind, start, end, ident=None):
        """The first uncounted range that fails this access, or None."""
        for entry in self.errors:
            if entry.bursts is not None or not entry.applies(port, kind, ident):
                continue
            if start < entry.end and entry.start < end:
                return entry
        return None

    def error_at(self, port, kind, start, end, ident=None):
        """Response of the first uncounted range that fails this access, or 0 (OKAY, false) when none does."""
        entry = self.error_entry(port, kind, start, end, ident)
        return RESP_OKAY if entry is None else entry.resp

    def free_range(self, start, length, since, label, ignore=()):
        """Fail on any read of [start, start + length) accepted after cycle since, or still returning data then.

        The check runs at once on the bursts logged so far and on every later burst.
        ignore holds (port name, ID) pairs whose reads may touch the range, such as copy reads.
        """
        entry = FreedRange(start, start + length, since, label, frozenset(ignore))
        for port in (self.r0, self.r1):
            for txn in port.transactions(entry.start, entry.end):
                if not entry.covers(txn):
                    continue
                if txn.issue_cycle > since:
                    port._fail(self.cycle, f"read of {label} accepted after cycle {since}: {txn}")
                if txn.done_cycle is None or txn.done_cycle > since:
                    port._fail(self.cycle, f"read of {label} still returning data after cycle {since}: {txn}")
        self.freed.append(entry)
        return entry

    def check_freed(self, port, txn):
        for entry in self.freed:
            if entry.covers(txn):
                port._fail(txn.issue_cycle, f"read of {entry.label}, freed after cycle {entry.since}: {txn}")

    def busy(self):
        return any(port.busy() for port in self.ports)

    def progress(self):
        """Count of every handshake so far, for the watchdog."""
        return self.r0.beats + self.r1.beats + self.w.beats + self.w.responses + sum(len(port.log) for port in self.ports)

    def check_idle(self):
        """Fail if bursts are still open or W beats arrived without an address."""
        for port in self.ports:
            if port.busy():
                raise AxiProtocolError(f"{port.name} still has {port.outstanding} bursts open")
        if self.w.w_beats:
            raise AxiProtocolError(f"{len(self.w.w_beats)} W beats arrived without a write address")
