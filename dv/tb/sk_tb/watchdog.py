"""Cycle watchdog."""

import logging

import cocotb
from cocotb.triggers import ClockCycles


class WatchdogTimeout(AssertionError):
    pass


class Watchdog:
    """Fail the test after idle_limit cycles without progress or after total_limit cycles."""

    def __init__(self, clock, progress, idle_limit=50_000, total_limit=10_000_000, check_every=64, describe=None, name="watchdog"):
        self.clock = clock
        self.progress = progress if callable(progress) else (lambda: tuple(source() for source in progress))
        self.idle_limit = idle_limit
        self.total_limit = total_limit
        self.check_every = check_every
        self.describe = describe
        self.name = name
        self.cycles = 0
        self.idle = 0
        self.log = logging.getLogger(f"sk_tb.{name}")
        self._kicked = False
        self._task = None

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def kick(self):
        """Count progress that the progress function does not see."""
        self._kicked = True

    def _state(self):
        return f" ({self.describe()})" if self.describe is not None else ""

    async def _run(self):
        last = self.progress()
        while True:
            await ClockCycles(self.clock, self.check_every)
            self.cycles += self.check_every
            value = self.progress()
            if value != last or self._kicked:
                last = value
                self.idle = 0
                self._kicked = False
            else:
                self.idle += self.check_every

            if self.idle >= self.idle_limit:
                message = f"{self.name}: no progress for {self.idle} cycles at cycle {self.cycles}{self._state()}"
                self.log.error(message)
                raise WatchdogTimeout(message)
            if self.cycles >= self.total_limit:
                message = f"{self.name}: {self.cycles} cycles reached the limit of {self.total_limit}{self._state()}"
                self.log.error(message)
                raise WatchdogTimeout(message)
