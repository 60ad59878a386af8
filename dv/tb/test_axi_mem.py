"""AXI memory model checks without a simulator."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sk_tb.axi_mem import RESP_DECERR, RESP_OKAY, RESP_SLVERR, AxiMemorySystem, AxiProtocolError, ReadPortConfig, SparseMemory, WritePortConfig  # noqa: E402

READ_SIGNALS = ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid", "rready")
WRITE_SIGNALS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awvalid", "awready", "wdata", "wstrb", "wlast", "wvalid", "wready", "bid", "bresp", "bvalid", "bready")


class Signal:
    def __init__(self):
        self.value = 0


class FakeTop:
    """Pins of sk_top as plain attributes."""

    def __init__(self):
        for name in ("clk", "rst_n"):
            setattr(self, name, Signal())
        for prefix in ("axi_r0", "axi_r1"):
            for name in READ_SIGNALS:
                setattr(self, f"{prefix}_{name}", Signal())
        for name in WRITE_SIGNALS:
            setattr(self, f"axi_w_{name}", Signal())
        self.rst_n.value = 1


class ReadMaster:
    """Issues a list of reads on one port and records every R beat."""

    def __init__(self, top, prefix, bursts, cache=0b0011):
        self.pin = lambda name: getattr(top, f"{prefix}_{name}")
        self.bursts = list(bursts)
        self.cache = cache
        self.beats = []
        self.issued = []
        self.rready = 1

    def drive(self, cycle):
        self.pin("rready").value = self.rready
        if not self.bursts:
            self.pin("arvalid").value = 0
            return
        ident, addr, beats, *rest = self.bursts[0]
        size, burst = rest if rest else (6, 1)
        for name, value in (("arid", ident), ("araddr", addr), ("arlen", beats - 1), ("arsize", size), ("arburst", burst), ("arcache", self.cache), ("arvalid", 1)):
            self.pin(name).value = value

    def observe(self, cycle):
        if self.pin("arvalid").value and self.pin("arready").value:
            self.issued.append((cycle, self.bursts.pop(0)))
        if self.pin("rvalid").value and self.pin("rready").value:
            self.beats.append((cycle, self.pin("rid").value, self.pin("rdata").value, self.pin("rresp").value, self.pin("rlast").value))


class WriteMaster:
    """Issues write bursts with W beats optionally ahead of the address."""

    def __init__(self, top, bursts, w_first=False):
        self.pin = lambda name: getattr(top, f"axi_w_{name}")
        self.aw = list(bursts)
        self.w = [(data, strobe, index == len(beats) - 1) for _, _, beats in bursts for index, (data, strobe) in enumerate(beats)]
        self.w_first = w_first
        self.responses = []

    def drive(self, cycle):
        self.pin("bready").value = 1
        if self.aw and not (self.w_first and self.w):
            ident, addr, beats = self.aw[0]
            for name, value in (("awid", ident), ("awaddr", addr), ("awlen", len(beats) - 1), ("awsize", 6), ("awburst", 1), ("awcache", 0b0011), ("awvalid", 1)):
                self.pin(name).value = value
        else:
            self.pin("awvalid").value = 0
        if self.w:
            data, strobe, last = self.w[0]
            self.pin("wdata").value = data
            self.pin("wstrb").value = strobe
            self.pin("wlast").value = int(last)
            self.pin("wvalid").value = 1
        else:
            self.pin("wvalid").value = 0

    def observe(self, cycle):
        if self.pin("awvalid").value and self.pin("awready").value:
            self.aw.pop(0)
        if self.pin("wvalid").value and self.pin("wready").value:
            self.w.pop(0)
        if self.pin("bvalid").value and self.pin("bready").value:
            self.responses.append((cycle, self.pin("bid").value, self.pin("bresp").value))


class Harness:
    def __init__(self, read_config=None, write_config=None, seed=1):
        self.top = FakeTop()
        self.mem = AxiMemorySystem(self.top, seed=seed, read_config=read_config, write_config=write_config)
        self.masters = []
        self.cycle = 0

    def step(self, count=1):
        for _ in range(count):
            self.mem.drive()
            for master in self.masters:
                master.drive(self.cycle)
            self.mem.sample()
            for master in self.masters:
                master.observe(self.cycle)
            self.cycle += 1


def pattern(address):
    return int.from_bytes(b"".join(((address + 4 * word) & 0xFFFFFFFF).to_bytes(4, "little") for word in range(16)), "little")


def filled_memory(harness, start, length):
    for address in range(start, start + length, 64):
        harness.mem.memory.write_beat(address, pattern(address))


def test_latency_and_data():
    harness = Harness(ReadPortConfig(latency=10))
    filled_memory(harness, 0x1000, 0x400)
    master = ReadMaster(harness.top, "axi_r0", [(3, 0x1000, 4)])
    harness.masters.append(master)
    harness.step(40)
    issue_cycle = master.issued[0][0]
    cycles = [beat[0] for beat in master.beats]
    print(f"AR at {issue_cycle}, beats at {cycles}")
    assert cycles == [issue_cycle + 10 + index for index in range(4)]
    assert [beat[2] for beat in master.beats] == [pattern(0x1000 + 64 * index) for index in range(4)]
    assert [beat[4] for beat in master.beats] == [0, 0, 0, 1]
    txn = harness.mem.r0.log[0]
    assert (txn.first_cycle, txn.done_cycle) == (issue_cycle + 10, issue_cycle + 13)


def test_reorder_across_ids_only():
    bursts = [(index % 4, 0x10000 + 0x400 * index, 4) for index in range(24)]
    harness = Harness(ReadPortConfig(latency=20, latency_jitter=30, rvalid_gap=0.2))
    master = ReadMaster(harness.top, "axi_r0", bursts)
    harness.masters.append(master)
    harness.step(600)
    assert len(master.beats) == 24 * 4
    done = [txn for txn in sorted(harness.mem.r0.log, key=lambda txn: txn.done_cycle)]
    issue_order = [txn.addr for txn in harness.mem.r0.log]
    done_order = [txn.addr for txn in done]
    print(f"{sum(1 for a, b in zip(issue_order, done_order) if a != b)} bursts completed out of issue order")
    assert issue_order != done_order
    for ident in range(4):
        same = [txn.addr for txn in done if txn.id == ident]
        assert same == sorted(same), f"id {ident} completed out of order"


def test_interleave_keeps_bursts_whole_by_default():
    bursts = [(index, 0x20000 + 0x400 * index, 8) for index in range(6)]
    harness = Harness(ReadPortConfig(latency=5))
    master = ReadMaster(harness.top, "axi_r1", bursts)
    harness.masters.append(master)
    harness.step(200)
    ids = [beat[1] for beat in master.beats]
    runs = [ids[index : index + 8] for index in range(0, len(ids), 8)]
    assert all(len(set(run)) == 1 for run in runs)


def test_outstanding_limit():
    bursts = [(index % 14, 0x30000 + 0x1000 * index, 2) for index in range(12)]
    harness = Harness(ReadPortConfig(latency=50, max_outstanding=4))
    master = ReadMaster(harness.top, "axi_r0", bursts)
    harness.masters.append(master)
    harness.step(400)
    log = harness.mem.r0.log
    assert len(log) == 12
    most = max(sum(1 for other in log if other.issue_cycle <= txn.issue_cycle <= other.done_cycle) for txn in log)
    print(f"at most {most} reads open")
    assert most <= 4


def test_utilisation_with_gaps():
    bursts = [(index % 8, 0x40000 + 0x1000 * index, 64) for index in range(16)]
    harness = Harness(ReadPortConfig(latency=10, rvalid_gap=0.5), seed=3)
    master = ReadMaster(harness.top, "axi_r0", bursts)
    harness.masters.append(master)
    harness.step(100)
    start = harness.mem.r0.snapshot()
    harness.step(1000)
    share = harness.mem.r0.utilisation_since(start)
    print(f"utilisation with half the cycles gapped: {share:.3f}")
    assert 0.45 < share < 0.55


@pytest.mark.parametrize(
    "burst, message",
    [
        ((0, 0x1000, 4, 6, 0), "not INCR"),
        ((0, 0x1000, 4, 5, 1), "size 5"),
        ((0, 0x1000, 65), "over 64"),
        ((0, 0x1FC0, 2), "4 KiB"),
    ],
)
def test_address_checks(burst, message):
    harness = Harness(ReadPortConfig(latency=5))
    harness.masters.append(ReadMaster(harness.top, "axi_r0", [burst]))
    with pytest.raises(AxiProtocolError, match=message):
        harness.step(10)


def test_attribute_check():
    harness = Harness(ReadPortConfig(latency=5))
    harness.masters.append(ReadMaster(harness.top, "axi_r1", [(0, 0x1000, 1)], cache=0))
    with pytest.raises(AxiProtocolError, match="cache"):
        harness.step(10)


def test_arvalid_must_hold():
    harness = Harness(ReadPortConfig(latency=5, arready_stall=1.0))
    master = ReadMaster(harness.top, "axi_r0", [(0, 0x1000, 1)])
    harness.masters.append(master)
    harness.step(3)
    master.bursts.clear()
    with pytest.raises(AxiProtocolError, match="ARVALID dropped"):
        harness.step(2)


def test_rready_required():
    harness = Harness(ReadPortConfig(latency=2))
    master = ReadMaster(harness.top, "axi_r0", [(0, 0x1000, 2)])
    master.rready = 0
    harness.masters.append(master)
    with pytest.raises(AxiProtocolError, match="RREADY low"):
        harness.step(10)


def test_valid_in_reset():
    harness = Harness(ReadPortConfig(latency=2))
    harness.masters.append(ReadMaster(harness.top, "axi_r0", [(0, 0x1000, 1)]))
    harness.top.rst_n.value = 0
    with pytest.raises(AxiProtocolError, match="while rst_n is low"):
        harness.step(3)


def test_reset_drops_open_reads():
    harness = Harness(ReadPortConfig(latency=30))
    master = ReadMaster(harness.top, "axi_r0", [(0, 0x1000, 4), (1, 0x2000, 4)])
    harness.masters.append(master)
    harness.step(10)
    master.bursts.clear()
    master.rready = 0
    harness.top.rst_n.value = 0
    harness.step(1)
    master.rready = 1
    harness.top.rst_n.value = 1
    harness.step(60)
    assert not master.beats
    assert all(txn.dropped for txn in harness.mem.r0.log)


def test_writes_strobes_and_order():
    harness = Harness(write_config=WritePortConfig(b_latency=3, b_latency_jitter=10, awready_stall=0.3, wready_stall=0.3))
    memory = harness.mem.memory
    memory.write(0x5000, bytes([0xEE]) * 256)
    full = (1 << 64) - 1
    even = int("01" * 32, 2)
    bursts = [
        (0, 0x5000, [(pattern(0x5000), full), (pattern(0x5040), even)]),
        (1, 0x5080, [(pattern(0x5080), full)]),
        (0, 0x50C0, [(pattern(0x50C0), 0)]),
    ]
    master = WriteMaster(harness.top, bursts, w_first=True)
    harness.masters.append(master)
    harness.step(100)
    assert [response[2] for response in master.responses] == [RESP_OKAY] * 3
    assert memory.read_beat(0x5000) == pattern(0x5000)
    raw = memory.read(0x5040, 64)
    expected = pattern(0x5040).to_bytes(64, "little")
    assert all(raw[lane] == (expected[lane] if lane % 2 == 0 else 0xEE) for lane in range(64))
    assert memory.read(0x50C0, 64) == bytes([0xEE]) * 64
    log = harness.mem.w.log
    assert log[0].done_cycle < log[2].done_cycle, "same-ID responses out of order"
    assert all(txn.done_cycle >= txn.first_cycle + 3 for txn in log)


def test_wlast_checked():
    harness = Harness()
    master = WriteMaster(harness.top, [(0, 0x6000, [(1, (1 << 64) - 1), (2, (1 << 64) - 1)])])
    master.w[0] = (1, (1 << 64) - 1, True)
    harness.masters.append(master)
    with pytest.raises(AxiProtocolError, match="WLAST=1 on beat 0"):
        harness.step(20)


def test_strobe_below_unaligned_start():
    harness = Harness()
    master = WriteMaster(harness.top, [(1, 0x7020, [(0, (1 << 64) - 1)])])
    harness.masters.append(master)
    with pytest.raises(AxiProtocolError, match="below the start address"):
        harness.step(20)


def test_unaligned_record_write():
    harness = Harness()
    upper = ((1 << 32) - 1) << 32
    master = WriteMaster(harness.top, [(1, 0x7020, [(pattern(0x7000), upper)])])
    harness.masters.append(master)
    harness.step(30)
    assert master.responses and harness.mem.memory.read(0x7020, 32) == pattern(0x7000).to_bytes(64, "little")[32:]
    assert harness.mem.memory.read(0x7000, 32) == bytes(32)


def test_error_ranges():
    harness = Harness(ReadPortConfig(latency=3))
    harness.mem.inject_error(0x8040, 64, write=False)
    harness.mem.inject_error(0x9000, 64, read=False)
    reader = ReadMaster(harness.top, "axi_r0", [(2, 0x8000, 3)])
    writer = WriteMaster(harness.top, [(3, 0x9000, [(pattern(0x9000), (1 << 64) - 1)])])
    harness.masters += [reader, writer]
    harness.step(40)
    assert [beat[3] for beat in reader.beats] == [RESP_OKAY, RESP_SLVERR, RESP_OKAY]
    assert writer.responses[0][2] == RESP_SLVERR
    assert harness.mem.memory.read_beat(0x9000) == 0


def test_counted_error_ranges():
    harness = Harness(ReadPortConfig(latency=3))
    harness.mem.inject_error(0x8040, 64, write=False, ids={14}, bursts=1)
    harness.mem.inject_error(0x7020, 32, read=False, ids={1}, bursts=1)
    reader = ReadMaster(harness.top, "axi_r0", [(2, 0x8000, 2), (14, 0x8000, 2), (14, 0x8040, 1)])
    upper = ((1 << 32) - 1) << 32
    writer = WriteMaster(harness.top, [(1, 0x7020, [(pattern(0x7000), upper)]), (1, 0x7020, [(pattern(0x7100), upper)])])
    harness.masters += [reader, writer]
    harness.step(60)
    print("only the second read burst, of ID 14, fails, and only on its second beat")
    assert [beat[3] for beat in reader.beats] == [RESP_OKAY, RESP_OKAY, RESP_OKAY, RESP_SLVERR, RESP_OKAY]
    print("the first record write fails and its data is kept until the second one lands")
    assert [response[2] for response in writer.responses] == [RESP_SLVERR, RESP_OKAY]
    assert 0x7020 not in harness.mem.failed_writes
    assert harness.mem.memory.read(0x7020, 32) == pattern(0x7100).to_bytes(64, "little")[32:]


def test_decode_error_ranges():
    harness = Harness(ReadPortConfig(latency=3))
    harness.mem.inject_error(0x80C0, 64, write=False, bursts=1, resp=RESP_DECERR)
    harness.mem.inject_error(0x9000, 64, read=False, resp=RESP_DECERR)
    reader = ReadMaster(harness.top, "axi_r0", [(2, 0x8000, 4)])
    writer = WriteMaster(harness.top, [(3, 0x9000, [(pattern(0x9000), (1 << 64) - 1)])])
    harness.masters += [reader, writer]
    harness.step(40)
    print("only the last beat of the read burst answers DECERR, and the burst notes it")
    assert [beat[3] for beat in reader.beats] == [RESP_OKAY, RESP_OKAY, RESP_OKAY, RESP_DECERR]
    txn = harness.mem.r0.log[0]
    assert txn.resp == RESP_DECERR and [beat for beat, _ in txn.error_beats] == [3]
    assert writer.responses[0][2] == RESP_DECERR


def test_error_fill():
    harness = Harness(ReadPortConfig(latency=3))
    harness.mem.memory.write_beat(0x8000, pattern(0x8000))
    harness.mem.memory.write_beat(0x8040, pattern(0x8040))
    harness.mem.inject_error(0x8040, 64, write=False, bursts=1, fill=0xA5)
    reader = ReadMaster(harness.top, "axi_r0", [(2, 0x8000, 2)])
    harness.masters.append(reader)
    harness.step(30)
    print("the failing beat carries the fill byte, the other beat the memory's data")
    assert [beat[3] for beat in reader.beats] == [RESP_OKAY, RESP_SLVERR]
    assert reader.beats[0][2] == pattern(0x8000)
    assert reader.beats[1][2] == int.from_bytes(b"\xa5" * 64, "little")


def test_failed_write_data():
    harness = Harness()
    harness.mem.inject_error(0x7000, 64, read=False, bursts=1)
    upper = ((1 << 32) - 1) << 32
    writer = WriteMaster(harness.top, [(1, 0x7020, [(pattern(0x7000), upper)])])
    harness.masters.append(writer)
    harness.step(30)
    assert harness.mem.failed_writes[0x7020].data[:32] == pattern(0x7000).to_bytes(64, "little")[32:]
    assert harness.mem.memory.read(0x7020, 32) == bytes(32)


def test_sparse_memory_spans_pages():
    memory = SparseMemory(fill=0xA5)
    memory.write(0xFFE, b"\x01\x02\x03\x04")
    assert memory.read(0xFFC, 8) == b"\xa5\xa5\x01\x02\x03\x04\xa5\xa5"
    memory.write_u64(0x2000, 0x1122334455667788)
    assert memory.read_u32(0x2004) == 0x11223344


def test_freed_range():
    harness = Harness(ReadPortConfig(latency=4))
    master = ReadMaster(harness.top, "axi_r1", [(0, 0x8000, 2)])
    harness.masters.append(master)
    harness.step(20)
    print("a read that finished before the free passes")
    harness.mem.free_range(0x8000, 0x1000, harness.cycle, "frame 8")
    print("a later read of the freed range fails at its address handshake")
    master.bursts.append((1, 0x8040, 1))
    with pytest.raises(AxiProtocolError, match="frame 8"):
        harness.step(4)
    print("a read still open when the range is freed fails at once")
    harness = Harness(ReadPortConfig(latency=30))
    master = ReadMaster(harness.top, "axi_r0", [(2, 0x9000, 1)])
    harness.masters.append(master)
    harness.step(5)
    with pytest.raises(AxiProtocolError, match="still returning"):
        harness.mem.free_range(0x9000, 0x1000, harness.cycle, "frame 9")


def test_freed_range_ignores_named_ids():
    harness = Harness(ReadPortConfig(latency=4))
    harness.mem.free_range(0xA000, 0x1000, 0, "frame 10", ignore={("r1", 15)})
    master = ReadMaster(harness.top, "axi_r1", [(15, 0xA000, 1)])
    harness.masters.append(master)
    print("a copy read of a freed frame is allowed when its ID is ignored")
    harness.step(12)
    assert len(master.beats) == 1
    print("a KV read of the same frame still fails")
    master.bursts.append((0, 0xA040, 1))
    with pytest.raises(AxiProtocolError, match="frame 10"):
        harness.step(4)


def test_valid_cycle_before_handshake():
    harness = Harness(ReadPortConfig(latency=4, arready_stall=0.6), WritePortConfig(awready_stall=0.6), seed=3)
    reads = ReadMaster(harness.top, "axi_r0", [(ident, 0x1000 + 0x40 * ident, 1) for ident in range(8)])
    writes = WriteMaster(harness.top, [(1, 0x2000 + 0x40 * index, [(index, (1 << 64) - 1)]) for index in range(8)])
    harness.masters += [reads, writes]
    harness.step(200)

    # Check each address waited from its first VALID cycle, which follows the previous handshake
    for log in (harness.mem.r0.log, harness.mem.w.log):
        assert len(log) == 8
        print([(txn.valid_cycle, txn.issue_cycle) for txn in log])
        assert all(txn.valid_cycle <= txn.issue_cycle for txn in log)
        assert any(txn.valid_cycle < txn.issue_cycle for txn in log)
        assert all(later.valid_cycle == earlier.issue_cycle + 1 for earlier, later in zip(log, log[1:]))
