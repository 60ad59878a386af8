"""Port-visible coverage bins."""

import json
import os
import struct
from pathlib import Path

import cocotb

BINS_FILE = "sk_bins.json"
FORMATS = ("bf16", "fp8", "compressed")
HEAD_DIMS = (64, 128, 256)
PAGES = (16, 32, 64)
STATUSES = ("SUCCESS", "ABORTED", "STALE_SLOT", "BAD_DESCRIPTOR", "INVALID_TRANSLATION", "FORMAT_MISMATCH", "DECODE_ERROR", "BUS_ERROR")
COMMANDS = {1: "attention", 2: "copy", 3: "compress", 4: "invalidate_sequence", 5: "invalidate_all"}
RANGES = ("start_mid_page", "end_mid_page", "partial_final_page", "single_token", "empty")
MASKS = ("causal", "window", "range", "causal_window", "row_all_masked")
COMPRESSED_FORMAT = 2


def bin_names():
    names = [f"shape.{kind}.d{dim}.p{page}" for kind in FORMATS for dim in HEAD_DIMS for page in PAGES]
    names += [f"group.{size}" for size in ("1", "mid", "16")]
    names += [f"qtok.{count}" for count in ("1", "mid", "16")]
    names += [f"range.{name}" for name in RANGES]
    names += [f"mask.{name}" for name in MASKS]
    names += [f"status.{name}" for name in STATUSES]
    names += [f"command.{name}" for name in COMMANDS.values()] + ["command.unknown"]
    names += ["append.bf16", "append.fp8", "slot.rewritten_under_queued_job"]
    return names


def _level(value):
    return "1" if value == 1 else "16" if value == 16 else "mid"


class Bins:
    def __init__(self):
        self.counts = dict.fromkeys(bin_names(), 0)
        self.enabled = os.environ.get("SK_COVERAGE", "0") == "1" and cocotb.is_simulation
        if self.enabled:
            self.write()

    # Rewrite the file on every hit, because cocotb gives no hook that is sure to run at exit
    def hit(self, name):
        self.counts[name] += 1
        self.write()

    def write(self):
        Path(BINS_FILE).write_text(json.dumps(self.counts, indent=1) + "\n")

    # Descriptor placed in a ring

    def descriptor(self, host, descriptor):
        if not self.enabled:
            return
        opcode = descriptor.encode()[0]
        self.hit(f"command.{COMMANDS.get(opcode, 'unknown')}")
        if opcode != 1 or not hasattr(descriptor, "qtok"):
            return
        config = host.slots[descriptor.slot]
        if config is None or config.cfg_override is not None:
            return

        # Sample the job shape and its range
        kind = "compressed" if self._any_compressed(host, descriptor, config.page) else ("fp8" if config.fp8 else "bf16")
        self.hit(f"shape.{kind}.d{config.head_dim}.p{config.page}")
        self.hit(f"group.{_level(config.group)}")
        self.hit(f"qtok.{_level(descriptor.qtok)}")
        start, end, page = descriptor.start, descriptor.end, config.page
        if start % page:
            self.hit("range.start_mid_page")
        if end % page:
            self.hit("range.end_mid_page")
        if end - start > page and end % page:
            self.hit("range.partial_final_page")
        if end - start == 1:
            self.hit("range.single_token")
        if end == start:
            self.hit("range.empty")

        # Sample the masks
        if config.causal:
            self.hit("mask.causal")
        if config.window:
            self.hit("mask.window")
        if config.causal and config.window:
            self.hit("mask.causal_window")
        if start > 0:
            self.hit("mask.range")
        if descriptor.new_rows:
            self.hit(f"append.{'fp8' if config.fp8 else 'bf16'}")

    def _any_compressed(self, host, descriptor, page):
        if descriptor.end <= descriptor.start:
            return False
        for block in range(descriptor.start // page, (descriptor.end - 1) // page + 1):
            entry = struct.unpack("<Q", host.memory.read(descriptor.bt_addr + 8 * block, 8))[0]
            if entry & 1 and (entry >> 1) & 0x3 == COMPRESSED_FORMAT:
                return True
        return False

    # Completion record read back

    def record(self, record):
        if not self.enabled:
            return
        if record.status < len(STATUSES):
            self.hit(f"status.{STATUSES[record.status]}")
        if record.masked_rows:
            self.hit("mask.row_all_masked")

    # Slot committed

    def slot_commit(self, host, slot):
        if not self.enabled:
            return
        for descriptor in host.pending.values():
            if getattr(descriptor, "slot", None) == slot and descriptor.encode()[0] in (1, 3):
                self.hit("slot.rewritten_under_queued_job")
                return


BINS = Bins()
