"""APB4 register access."""

import logging
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, Lock
from cocotbext.apb import ApbBus, ApbMaster


class ApbError(AssertionError):
    pass


@dataclass
class ApbAccess:
    write: bool
    addr: int
    data: int
    error: bool
    aborted: bool = False
    wait_states: int = 0

    def __str__(self):
        kind = "write" if self.write else "read"
        status = "aborted" if self.aborted else ("PSLVERR" if self.error else "ok")
        return f"APB {kind} 0x{self.addr:03x} data=0x{self.data:08x} {status}"


class ApbDriver:
    """Register reads and writes through the cocotbext-apb master, with PSLVERR per access."""

    def __init__(self, dut, clock=None, prefix="apb", seed=1, timeout_cycles=1000, wait_states=1, verbose=False):
        self.clock = clock if clock is not None else dut.clk
        self.bus = ApbBus.from_prefix(dut, prefix)
        self.timeout_cycles = timeout_cycles
        self.wait_states = wait_states

        # Filter the master's banner and per-access lines unless asked
        if not verbose:
            logging.getLogger(f"cocotb.apb_host.{prefix}").addFilter(lambda record: record.levelno >= logging.WARNING)
        self.master = ApbMaster(self.bus, self.clock, timeout_max=timeout_cycles, seednum=seed)

        # Sample PSLVERR here so that an error is reported, never raised inside the master
        self.master.pslverr_present = False
        self.log = logging.getLogger("sk_tb.apb")
        self.accesses = []
        self.generation = 0
        self._lock = Lock()

    @property
    def error_count(self):
        return sum(1 for access in self.accesses if access.error)

    def abort(self):
        """Drop the access in progress, for a reset in mid-transfer."""
        if not self._lock.locked():
            return
        self.generation += 1
        self.master.clear()

        # Restart the master's bus task, which has no public way to drop a transfer that PREADY never ends
        self.master._run_coroutine_obj.cancel()
        self.master._run_coroutine_obj = cocotb.start_soon(self.master._run())
        self.bus.psel.value = 0
        self.bus.penable.value = 0

    async def _transfer(self, write, addr, data, strobe):
        async with self._lock:
            generation = self.generation
            if write:
                self.master.write_nowait(addr, data, strobe)
            else:
                self.master.read_nowait(addr)

            # Wait for the completing cycle of this transfer
            waited = 0
            wait_states = 0
            while True:
                await FallingEdge(self.clock)
                if self.generation != generation:
                    access = ApbAccess(write, addr, data, False, aborted=True)
                    break
                if int(self.bus.psel.value) and int(self.bus.penable.value):
                    if int(self.bus.pready.value):
                        error = bool(int(self.bus.pslverr.value))
                        value = data if write else int(self.bus.prdata.value)
                        access = ApbAccess(write, addr, value, error, wait_states=wait_states)
                        break
                    wait_states += 1
                waited += 1
                if waited > self.timeout_cycles + 4:
                    raise ApbError(f"APB {'write' if write else 'read'} 0x{addr:03x}: PREADY not seen in {waited} cycles")
            self.master.queue_rx.clear()
            if self.wait_states is not None and not access.aborted and access.wait_states != self.wait_states:
                raise ApbError(f"{access}: {access.wait_states} wait states, expected {self.wait_states}")
            self.accesses.append(access)
            self.log.debug("%s", access)
            return access

    async def write_status(self, addr, data, strobe=0xF):
        """Write and return the access record, whatever PSLVERR was."""
        return await self._transfer(True, addr, data & 0xFFFFFFFF, strobe)

    async def read_status(self, addr):
        """Read and return the access record, whatever PSLVERR was."""
        return await self._transfer(False, addr, 0, 0)

    async def write(self, addr, data, strobe=0xF, expect_error=False):
        access = await self.write_status(addr, data, strobe)
        self._check(access, expect_error)
        return access

    async def read(self, addr, expect_error=False):
        access = await self.read_status(addr)
        self._check(access, expect_error)
        return access.data

    async def poll(self, addr, mask, value, timeout_cycles=100_000):
        """Read addr until (data & mask) == value; return the data."""
        reads = 0
        while True:
            data = await self.read(addr)
            if data & mask == value:
                return data
            reads += 1
            if reads * 3 > timeout_cycles:
                raise ApbError(f"0x{addr:03x} & 0x{mask:08x} still 0x{data & mask:08x}, expected 0x{value:08x}")

    def start_write(self, addr, data, strobe=0xF, expect_error=False):
        """Start a write in the background and return its task."""
        return cocotb.start_soon(self.write(addr, data, strobe, expect_error))

    def start_read(self, addr, expect_error=False):
        return cocotb.start_soon(self.read(addr, expect_error))

    def _check(self, access, expect_error):
        if access.aborted:
            raise ApbError(f"{access} by a reset")
        if expect_error is not None and access.error != expect_error:
            expected = "PSLVERR" if expect_error else "no PSLVERR"
            self.log.error("%s, expected %s", access, expected)
            raise ApbError(f"{access}, expected {expected}")
