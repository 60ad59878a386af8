# Common cell and RAM wrapper tests

import os
import random
from collections import deque
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

REPOSITORY = Path(__file__).resolve().parents[3]
CYCLE_LIMIT = 20000

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def repository_path(variable, default):
    path = Path(os.environ.get(variable, default))
    return (path if path.is_absolute() else REPOSITORY / path).resolve()


def rtl_root():
    return repository_path("SK_RTL_ROOT", "rtl")


def build_root():
    return repository_path("SK_BUILD_DIR", "build/sim")


# Drive clock and reset


class Bench:
    """Clock, reset and a cycle watchdog around one cell."""

    def __init__(self, dut, inputs):
        self.dut = dut
        self.inputs = inputs
        self.cycle = 0

    async def start(self):
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value
        Clock(self.dut.clk, 10, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def step(self):
        """Finish the cycle at the next rising edge and return at the falling edge."""
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"


def value(signal):
    return int(signal.value)


# Test FIFOs and register slice


async def stream_traffic(bench, model, depth, cycles, in_rate, out_rate, ram_fifo, has_count=True):
    """Random pushes and pops against a Python queue; checks order, count and ready."""
    dut = bench.dut
    sent = 0
    for _ in range(cycles):
        dut.in_valid.value = int(random.random() < in_rate)
        dut.in_data.value = random.getrandbits(len(dut.in_data))
        dut.out_ready.value = int(random.random() < out_rate)
        await ReadOnly()
        in_valid = value(dut.in_valid)
        in_ready = value(dut.in_ready)
        out_valid = value(dut.out_valid)
        out_ready = value(dut.out_ready)
        pop = out_valid and out_ready
        if has_count:
            assert value(dut.count) == len(model), "count differs from the model"
            if ram_fifo:
                assert in_ready == int(len(model) < depth or pop), "in_ready wrong"
            else:
                assert in_ready == int(len(model) < depth or out_ready), "in_ready wrong"
        if out_valid:
            assert model, "out_valid with nothing stored"
            assert value(dut.out_data) == model[0], "data out of order"
        if pop:
            model.popleft()
        if in_valid and in_ready:
            model.append(value(dut.in_data))
            sent += 1
        await bench.step()
    return sent


async def drain(bench, model):
    dut = bench.dut
    dut.in_valid.value = 0
    dut.out_ready.value = 1
    while model:
        await ReadOnly()
        if value(dut.out_valid):
            assert value(dut.out_data) == model.popleft(), "data out of order while draining"
        await bench.step()


async def reset_under_traffic(bench, model, depth, ram_fifo, has_count=True):
    """Reset in mid-traffic, check that nothing is accepted, then push in the first cycle after."""
    dut = bench.dut
    await stream_traffic(bench, model, depth, 30, 0.9, 0.2, ram_fifo, has_count)
    dut.rst_n.value = 0
    for _ in range(3):
        await ReadOnly()
        assert value(dut.in_ready) == 0, "input accepted during reset"
        await bench.step()
    dut.rst_n.value = 1
    model.clear()
    assert value(dut.out_valid) == 0, "output survived reset"
    if has_count:
        assert value(dut.count) == 0, "count survived reset"
    await stream_traffic(bench, model, depth, 200, 0.7, 0.6, ram_fifo, has_count)
    await drain(bench, model)


async def reset_released_on_edge(bench, model, depth, ram_fifo, has_count=True):
    """Reset in mid-traffic and raise rst_n in the same time step as a rising edge."""
    dut = bench.dut
    await stream_traffic(bench, model, depth, 30, 0.9, 0.2, ram_fifo, has_count)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    for _ in range(3):
        await bench.step()

    # Release on the edge itself, so that the cell leaves reset on that edge
    await Timer(5, unit="ns")
    dut.rst_n.value = 1
    model.clear()
    await ReadOnly()
    assert value(dut.clk) == 1, "rst_n not raised on a rising edge"
    await FallingEdge(dut.clk)
    assert value(dut.out_valid) == 0, "output survived reset"
    assert value(dut.in_ready) == 1, "input refused in the first cycle after reset"
    await stream_traffic(bench, model, depth, 200, 0.7, 0.6, ram_fifo, has_count)
    await drain(bench, model)


async def fifo_test(dut, ram_fifo):
    depth = int(os.environ["SK_DEPTH"])
    bench = Bench(dut, {"rst_n": 0, "in_valid": 0, "in_data": 0, "out_ready": 0})
    await bench.start()
    model = deque()

    # Random traffic at several rates
    dut._log.info("random traffic")
    for in_rate, out_rate in ((0.9, 0.3), (0.5, 0.5), (0.3, 0.9), (1.0, 1.0)):
        await stream_traffic(bench, model, depth, 400, in_rate, out_rate, ram_fifo)
    await drain(bench, model)

    # Fill, then push and pop together while full
    dut._log.info("push and pop while full")
    await stream_traffic(bench, model, depth, depth + 8, 1.0, 0.0, ram_fifo)
    assert len(model) == depth, "FIFO did not fill"
    await stream_traffic(bench, model, depth, 50, 1.0, 1.0, ram_fifo)
    assert len(model) == depth, "FIFO lost throughput while full"

    # Streaming rate with both sides always ready
    dut._log.info("streaming rate")
    await drain(bench, model)
    sent = await stream_traffic(bench, model, depth, 200, 1.0, 1.0, ram_fifo)
    assert sent >= 200 - depth, f"only {sent} transfers in 200 cycles"

    # Reset in mid-traffic
    dut._log.info("reset under traffic")
    await reset_under_traffic(bench, model, depth, ram_fifo)
    dut._log.info("reset released on a clock edge")
    await reset_released_on_edge(bench, model, depth, ram_fifo)


@cocotb.test()
async def fifo_flops(dut):
    await fifo_test(dut, ram_fifo=False)


@cocotb.test()
async def fifo_ram(dut):
    await fifo_test(dut, ram_fifo=True)


@cocotb.test()
async def reg_slice(dut):
    bench = Bench(dut, {"rst_n": 0, "in_valid": 0, "in_data": 0, "out_ready": 0})
    await bench.start()
    model = deque()
    dut._log.info("random traffic")
    for in_rate, out_rate in ((0.8, 0.4), (0.4, 0.8), (1.0, 1.0)):
        await stream_traffic(bench, model, 2, 500, in_rate, out_rate, False, has_count=False)
    await drain(bench, model)
    sent = await stream_traffic(bench, model, 2, 100, 1.0, 1.0, False, has_count=False)
    assert sent >= 98, f"only {sent} transfers in 100 cycles"
    dut._log.info("reset under traffic")
    await reset_under_traffic(bench, model, 2, False, has_count=False)
    dut._log.info("reset released on a clock edge")
    await reset_released_on_edge(bench, model, 2, False, has_count=False)


# Test arbiters


class WeightedRoundRobin:
    """Grant order of the weighted round-robin arbiter; all weights 1 gives plain round-robin."""

    def __init__(self, count):
        self.count = count
        self.pointer = 0
        self.holder = None
        self.streak = 0

    def pick(self, request):
        for offset in range(self.count):
            index = (self.pointer + offset) % self.count
            if request >> index & 1:
                return index
        return None

    def take(self, index, weight):
        self.streak = self.streak + 1 if index == self.holder else 1
        if self.streak >= max(weight, 1):
            self.pointer = (index + 1) % self.count
            self.holder = None
            self.streak = 0
        else:
            self.pointer = index
            self.holder = index


async def arbiter_test(dut, weighted):
    count = len(dut.request)
    weight_width = int(os.environ.get("SK_WEIGHT_WIDTH", "1"))
    inputs = {"rst_n": 0, "request": 0, "advance": 0}
    if weighted:
        inputs["weight"] = 0
    bench = Bench(dut, inputs)
    await bench.start()
    model = WeightedRoundRobin(count)
    weights = [1] * count
    grants = [0] * count
    dut._log.info("random requests, then full load")

    for cycle in range(3000):
        busy = cycle < 1500
        if weighted and busy and cycle % 500 == 0:
            weights = [random.randrange(1 << weight_width) for _ in range(count)]
            packed = 0
            for index, weight in enumerate(weights):
                packed |= weight << (index * weight_width)
            dut.weight.value = packed
        request = random.getrandbits(count) if busy else (1 << count) - 1
        dut.request.value = request
        dut.advance.value = int(request != 0 and random.random() < 0.7)
        await ReadOnly()
        expected = model.pick(request)
        if expected is None:
            assert value(dut.grant) == 0, "grant without request"
        else:
            assert value(dut.grant) == 1 << expected, f"cycle {cycle}: grant {value(dut.grant):b}, expected index {expected}"
            assert value(dut.grant_index) == expected, "grant_index wrong"
            if value(dut.advance):
                model.take(expected, weights[expected])
                if not busy:
                    grants[expected] += 1
        await bench.step()

    # Share under full load follows the weights
    expected_share = [max(weight, 1) for weight in weights]
    dut._log.info("grants under full load %s, weights %s", grants, weights)
    for index in range(count):
        share = grants[index] / sum(grants)
        target = expected_share[index] / sum(expected_share)
        assert abs(share - target) < 0.05, f"requester {index} got {share:.3f}, expected {target:.3f}"


@cocotb.test()
async def rr_arb(dut):
    await arbiter_test(dut, weighted=False)


@cocotb.test()
async def wrr_arb(dut):
    await arbiter_test(dut, weighted=True)


# Test delay line and counters


@cocotb.test()
async def delay(dut):
    stages = int(os.environ["SK_STAGES"])
    bench = Bench(dut, {"rst_n": 0, "in_valid": 0, "in_data": 0})
    await bench.start()
    history = deque([(0, 0)] * stages)
    dut._log.info("random valid pattern through %d stages", stages)
    for _ in range(500):
        dut.in_valid.value = int(random.random() < 0.6)
        dut.in_data.value = random.getrandbits(len(dut.in_data))
        await ReadOnly()
        history.append((value(dut.in_valid), value(dut.in_data)))
        expected_valid, expected_data = history.popleft()
        assert value(dut.out_valid) == expected_valid, "valid not delayed by STAGES"
        if expected_valid:
            assert value(dut.out_data) == expected_data, "data not delayed by STAGES"
        await bench.step()


@cocotb.test()
async def counters(dut):
    width = len(dut.bits)
    count_width = (width + 1).bit_length()
    dut._log.info("random %d-bit vectors", width)
    for trial in range(300):
        bits = random.getrandbits(width) if trial > 1 else (0 if trial == 0 else (1 << width) - 1)
        dut.bits.value = bits
        await Timer(1, unit="ns")
        assert value(dut.count) == bin(bits).count("1"), "popcount wrong"
        assert value(dut.total) == bin(bits).count("1"), "prefix total wrong"
        prefix = value(dut.prefix)
        for index in range(width):
            expected = bin(bits & ((1 << index) - 1)).count("1")
            got = (prefix >> (index * count_width)) & ((1 << count_width) - 1)
            assert got == expected, f"prefix {index} is {got}, expected {expected}"


# Test RAM wrappers


def check_mapping(dut):
    """Compare the storage the wrapper chose with the expected flops or macro array."""
    expected = os.environ["SK_MAPPING"]
    children = {handle._name for handle in dut}
    if expected == "flops":
        assert "g_flops" in children, "expected flops"
        return
    assert "g_macros" in children, "expected macros"
    shape = f"{value(dut.MacroDepth)}x{value(dut.MacroWidth)}"
    array = f"{shape}x{value(dut.Banks)}x{value(dut.Slices)}"
    dut._log.info("macro %s, %d banks of %d slices", shape, value(dut.Banks), value(dut.Slices))
    assert array == expected, f"macro array {array}, expected {expected}"


async def ram_start(dut, inputs):
    check_mapping(dut)
    for name, level in inputs.items():
        getattr(dut, name).value = level
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    await FallingEdge(dut.clk)


@cocotb.test()
async def ram_sp(dut):
    depth = int(os.environ["SK_DEPTH"])
    width = len(dut.write_data)
    await ram_start(dut, {"enable": 0, "write_enable": 0, "address": 0, "write_data": 0})
    dut._log.info("random reads and writes over %d rows", depth)
    contents = {}
    expected = None
    hot = [random.randrange(depth) for _ in range(8)] + [0, depth - 1]
    for cycle in range(4000):
        address = random.choice(hot) if random.random() < 0.5 else random.randrange(depth)
        operation = random.choice(("read", "read", "write", "write", "idle"))
        data = random.getrandbits(width)
        dut.enable.value = int(operation != "idle")
        dut.write_enable.value = int(operation == "write")
        dut.address.value = address
        dut.write_data.value = data
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if operation == "write":
            contents[address] = data
        elif operation == "read":
            expected = contents.get(address)
        if expected is not None:
            assert value(dut.read_data) == expected, f"cycle {cycle}: read data wrong or not held"


@cocotb.test()
async def ram_1r1w(dut):
    depth = int(os.environ["SK_DEPTH"])
    width = len(dut.write_data)
    inputs = {"write_enable": 0, "write_address": 0, "write_data": 0, "read_enable": 0, "read_address": 0}
    await ram_start(dut, inputs)
    dut._log.info("random reads and writes over %d rows, some to the row being written", depth)
    contents = {}
    expected = None
    hot = [random.randrange(depth) for _ in range(8)] + [0, depth - 1]
    for cycle in range(4000):
        write = random.random() < 0.6
        read = random.random() < 0.6
        write_address = random.choice(hot) if random.random() < 0.5 else random.randrange(depth)
        read_address = write_address if random.random() < 0.2 else random.choice(hot)
        data = random.getrandbits(width)
        dut.write_enable.value = int(write)
        dut.write_address.value = write_address
        dut.write_data.value = data
        dut.read_enable.value = int(read)
        dut.read_address.value = read_address
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        # A read of the row written in the same cycle sees the old contents
        if read:
            expected = contents.get(read_address)
        if write:
            contents[write_address] = data
        if expected is not None:
            assert value(dut.read_data) == expected, f"cycle {cycle}: read data wrong or not held"


# Build and run each case


CASES = [
    ("fifo_flops", "sk_fifo", {"WIDTH": 8, "DEPTH": 2}, {}),
    ("fifo_flops", "sk_fifo", {"WIDTH": 16, "DEPTH": 5}, {}),
    ("fifo_ram", "sk_fifo_ram", {"WIDTH": 12, "DEPTH": 6}, {}),
    ("fifo_ram", "sk_fifo_ram", {"WIDTH": 100, "DEPTH": 200}, {}),
    ("reg_slice", "sk_reg_slice", {"WIDTH": 16}, {}),
    ("rr_arb", "sk_rr_arb", {"N": 5}, {}),
    ("wrr_arb", "sk_wrr_arb", {"N": 4, "WEIGHT_WIDTH": 3}, {}),
    ("delay", "sk_delay", {"WIDTH": 8, "STAGES": 0}, {}),
    ("delay", "sk_delay", {"WIDTH": 8, "STAGES": 3}, {}),
    ("counters", "sk_counters_tb", {"WIDTH": 13}, {}),
    ("ram_sp", "sk_ram_sp", {"DEPTH": 16, "WIDTH": 8}, {"MAPPING": "flops"}),
    ("ram_sp", "sk_ram_sp", {"DEPTH": 512, "WIDTH": 512}, {"MAPPING": "256x256x2x2"}),
    ("ram_sp", "sk_ram_sp", {"DEPTH": 64, "WIDTH": 256}, {"MAPPING": "64x256x1x1"}),
    ("ram_sp", "sk_ram_sp", {"DEPTH": 3000, "WIDTH": 39}, {"MAPPING": "2048x39x2x1"}),
    ("ram_1r1w", "sk_ram_1r1w", {"DEPTH": 16, "WIDTH": 8}, {"MAPPING": "flops"}),
    ("ram_1r1w", "sk_ram_1r1w", {"DEPTH": 512, "WIDTH": 512}, {"MAPPING": "128x64x4x8"}),
    ("ram_1r1w", "sk_ram_1r1w", {"DEPTH": 200, "WIDTH": 46}, {"MAPPING": "128x64x2x1"}),
]


def case_name(case):
    test, _, parameters, _ = case
    return test + "_" + "_".join(f"{key.lower()}{level}" for key, level in parameters.items())


@pytest.mark.parametrize("case", CASES, ids=case_name)
def test_common(case):
    test, toplevel, parameters, settings = case
    rtl = rtl_root()
    build_dir = build_root() / "common" / case_name(case)
    sources = []
    if toplevel == "sk_counters_tb":
        sources.append(Path(__file__).resolve().parent / "sk_counters_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters,
        build_dir=build_dir,
        # Compile without optimization, since each model runs for a few seconds only
        build_args=[
            "-CFLAGS",
            "-O0",
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-F",
            str(rtl / "common" / "common.f"),
            "-F",
            str(rtl / "ram" / "ram.f"),
            "-F",
            str(rtl / "ram" / "sim" / "sim.f"),
            "-F",
            str(rtl / "checkers" / "sk_common_chk.f"),
        ],
    )
    seed = 1 + CASES.index(case)
    environment = {f"SK_{key}": str(level) for key, level in {**parameters, **settings}.items()}
    runner.test(
        test_module="test_common",
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_filter=rf"\.{test}$",
        seed=seed,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=environment,
    )
