"""Top-level testbench environment."""

import logging

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer

from .apb import ApbDriver
from .axi_mem import AxiMemorySystem, ReadPortConfig, WritePortConfig
from .runner import plusarg_int
from .watchdog import Watchdog

CLOCK_PERIOD_PS = 2778
MEMORY_LATENCY = 180
LATENCY_JITTER = 24
APB_INPUTS = ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot")
AXI_HANDSHAKE_INPUTS = ("axi_r0_arready", "axi_r0_rvalid", "axi_r1_arready", "axi_r1_rvalid", "axi_w_awready", "axi_w_wready", "axi_w_bvalid")


class ResetError(AssertionError):
    pass


def default_read_config():
    """180 cycles of read latency on average, with jitter so that IDs reorder, and some ARREADY and RVALID gaps."""
    return ReadPortConfig(
        latency=MEMORY_LATENCY - LATENCY_JITTER // 2,
        latency_jitter=LATENCY_JITTER,
        arready_stall=0.05,
        rvalid_gap=0.05,
    )


def default_write_config():
    """Write backpressure on AW and W, and B responses that come late and out of order."""
    return WritePortConfig(awready_stall=0.05, wready_stall=0.05, b_latency=16, b_latency_jitter=48, bvalid_gap=0.1)


def streaming_read_config():
    """180 cycles of latency with reordering across IDs and no gaps, as the utilization target assumes."""
    return ReadPortConfig(latency=MEMORY_LATENCY - LATENCY_JITTER // 2, latency_jitter=LATENCY_JITTER)


class TopEnv:
    """Clock, reset, AXI memory, APB driver and watchdog around sk_top."""

    def __init__(
        self,
        dut,
        seed=None,
        read_config=None,
        write_config=None,
        idle_limit=50_000,
        total_limit=10_000_000,
        check_irq_in_reset=True,
        apb_verbose=False,
    ):
        self.dut = dut
        self.seed = plusarg_int("sk_seed", 1) if seed is None else seed
        self.log = logging.getLogger("sk_tb.env")
        self.log.setLevel(logging.INFO)
        self.check_irq_in_reset = check_irq_in_reset
        self.mem = AxiMemorySystem(
            dut,
            seed=self.seed,
            read_config=read_config if read_config is not None else default_read_config(),
            write_config=write_config if write_config is not None else default_write_config(),
        )
        self.memory = self.mem.memory
        self.apb = None
        self.apb_verbose = apb_verbose
        self.watchdog = Watchdog(dut.clk, self.progress, idle_limit=idle_limit, total_limit=total_limit, describe=self.describe)
        self.resets = 0

    @property
    def cycle(self):
        return self.mem.cycle

    def progress(self):
        """AXI handshakes and resets; register polling alone does not count."""
        return (self.mem.progress(), self.resets)

    def describe(self):
        ports = ", ".join(f"{port.name}: {port.outstanding} open, {port.beats} beats" for port in self.mem.ports)
        return f"cycle {self.mem.cycle}, {ports}, irq={int(self.dut.irq.value)}"

    async def start(self, reset_cycles=16):
        """Start the clock and the models, then reset the block."""
        self.dut.rst_n.value = 0
        for name in APB_INPUTS:
            getattr(self.dut, name).value = 0
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start()

        # Start the memory models one cycle later on a netlist, whose outputs stay X until an edge in reset
        if plusarg_int("sk_x_start", 0):
            for name in AXI_HANDSHAKE_INPUTS:
                getattr(self.dut, name).value = 0
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
        self.mem.start()
        self.apb = ApbDriver(self.dut, seed=self.seed, verbose=self.apb_verbose)
        self.watchdog.start()
        self.log.info("seed %d, reset for %d cycles", self.seed, reset_cycles)
        await self.reset(reset_cycles)
        return self

    async def reset(self, cycles=16, before_release=None):
        """Hold rst_n low for cycles clocks and check that the APB port stays quiet.

        before_release is called one cycle before rst_n rises, so that whatever it
        starts (an APB access, for example) is on the pins in the first cycle after reset.
        With cycles=1 exactly one rising edge samples rst_n low.
        """
        if cycles < 1:
            raise ValueError("reset needs at least one cycle")
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        if self.apb is not None:
            self.apb.abort()
        self.resets += 1
        if cycles == 1 and before_release is not None:
            before_release()
        for index in range(cycles):
            await ReadOnly()
            if index > 0:
                self._check_quiet_in_reset()
            await RisingEdge(self.dut.clk)
            if index == cycles - 2 and before_release is not None:
                before_release()
        self.dut.rst_n.value = 1

        # Check the cycle after the last reset edge too, which is the only one of a one-cycle reset
        await ReadOnly()
        self._check_quiet_in_reset()
        await FallingEdge(self.dut.clk)
        self.log.info("reset %d released at cycle %d", self.resets, self.mem.cycle)

    def _check_quiet_in_reset(self):
        if int(self.dut.apb_pready.value):
            raise ResetError(f"apb_pready high while rst_n is low at cycle {self.mem.cycle}")
        if self.check_irq_in_reset and int(self.dut.irq.value):
            raise ResetError(f"irq high while rst_n is low at cycle {self.mem.cycle}")

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_irq(self, timeout_cycles=100_000):
        """Wait for irq high; return the cycle it was seen."""
        if int(self.dut.irq.value):
            return self.mem.cycle
        timeout = Timer(timeout_cycles * CLOCK_PERIOD_PS, unit="ps")
        edge = RisingEdge(self.dut.irq)
        if await First(edge, timeout) is timeout:
            raise AssertionError(f"irq not raised within {timeout_cycles} cycles ({self.describe()})")
        return self.mem.cycle

    async def finish(self, drain_cycles=0):
        """Check that the memory system is idle and report the port counters."""
        if drain_cycles:
            await self.cycles(drain_cycles)
        self.watchdog.stop()
        for port in self.mem.ports:
            self.log.info("%s: %d bursts, %d beats in %d cycles", port.name, len(port.log), port.beats, port.cycles)
        self.mem.check_idle()
