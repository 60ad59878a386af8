"""APB register map."""

from dataclasses import dataclass

from .spec import DEFAULT_BUILD, RING_COUNT, SLOT_COUNT, EngineState, SlotConfig, Status

ID_VALUE = 0x534B5041
RING_BLOCK = 0x100
RING_STRIDE = 0x20
CRING_BLOCK = 0x200
COUNTER_BLOCK = 0x300
SLOT_BLOCK = 0x400
SLOT_STRIDE = 0x40

IRQ_COMPLETION = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_DRAINED_SHIFT = 4
IRQ_MASK = IRQ_COMPLETION | IRQ_ERROR | 0xF << IRQ_DRAINED_SHIFT

ERR_INFO_QUEUE_SHIFT = 8
ERR_INFO_OWN_SHIFT = 16
ERR_INFO_MASK = 0xFF | 0x3 << ERR_INFO_QUEUE_SHIFT | 0xFF << ERR_INFO_OWN_SHIFT

RING_PAUSE = 1 << 0
RING_DRAIN = 1 << 1
RING_ABORT = 1 << 2
RING_EMPTY = 1 << 3

COUNTERS = [
    "CYCLES",
    "R0_BEATS",
    "R1_BEATS",
    "W_BEATS",
    "JOBS_DONE",
    "JOBS_FAILED",
    "BTC_HITS",
    "BTC_MISSES",
    "FENCE_LAST",
    "FENCE_MAX",
    "RECORDS_LOST",
]


@dataclass(frozen=True)
class Register:
    """One register: writable and readable bits, reset value and whether hardware changes it."""

    name: str
    offset: int
    access: str
    mask: int
    reset: int
    dynamic: bool = False


def ring_offset(queue, offset):
    return RING_BLOCK + RING_STRIDE * queue + offset


def slot_offset(slot, offset):
    return SLOT_BLOCK + SLOT_STRIDE * slot + offset


def register_map(build=DEFAULT_BUILD):
    """Every mapped offset; any other offset answers with PSLVERR."""
    registers = [
        Register("ID", 0x000, "RO", 0xFFFFFFFF, ID_VALUE),
        Register("PARAMS", 0x004, "RO", 0x0F0F0F0F, build.params_word),
        Register("CTRL", 0x008, "RW", 0x1, 0),
        Register("STATUS", 0x00C, "RO", 0x1, 0x1, dynamic=True),
        Register("KV_BASE_LO", 0x010, "RW", 0xFFFFFFC0, 0),
        Register("KV_BASE_HI", 0x014, "RW", 0xFFFFFFFF, 0),
        Register("FRAME_SHIFT", 0x018, "RW", 0x3F, 13),
        Register("IRQ_STATUS", 0x020, "W1C", IRQ_MASK, 0, dynamic=True),
        Register("IRQ_ENABLE", 0x024, "RW", IRQ_MASK, 0),
        Register("ERR_INFO", 0x028, "RO", ERR_INFO_MASK, 0, dynamic=True),
        Register("ERR_TAG", 0x02C, "RO", 0xFFFFFFFF, 0, dynamic=True),
        Register("ERR_SLOT", 0x030, "RO", 0xFFFF, 0, dynamic=True),
    ]
    for queue in range(RING_COUNT):
        prefix = f"RING{queue}_"
        registers += [
            Register(prefix + "BASE_LO", ring_offset(queue, 0x00), "RW", 0xFFFFFFC0, 0),
            Register(prefix + "BASE_HI", ring_offset(queue, 0x04), "RW", 0xFFFFFFFF, 0),
            Register(prefix + "SIZE", ring_offset(queue, 0x08), "RW", 0x1F, 4),
            Register(prefix + "HEAD", ring_offset(queue, 0x0C), "RO", 0xFFFF, 0, dynamic=True),
            Register(prefix + "TAIL", ring_offset(queue, 0x10), "RW", 0xFFFF, 0),
            Register(prefix + "WEIGHT", ring_offset(queue, 0x14), "RW", 0xFF, 1),
            Register(prefix + "CTRL", ring_offset(queue, 0x18), "RW", RING_PAUSE | RING_DRAIN | RING_ABORT, 0, dynamic=True),
            Register(prefix + "STATUS", ring_offset(queue, 0x1C), "RO", 0xF, RING_EMPTY, dynamic=True),
        ]
    registers += [
        Register("CRING_BASE_LO", CRING_BLOCK + 0x00, "RW", 0xFFFFFFC0, 0),
        Register("CRING_BASE_HI", CRING_BLOCK + 0x04, "RW", 0xFFFFFFFF, 0),
        Register("CRING_SIZE", CRING_BLOCK + 0x08, "RW", 0x1F, 4),
        Register("CRING_HEAD", CRING_BLOCK + 0x0C, "RW", 0xFFFF, 0),
        Register("CRING_TAIL", CRING_BLOCK + 0x10, "RO", 0xFFFF, 0, dynamic=True),
    ]
    for index, name in enumerate(COUNTERS):
        registers.append(Register(name, COUNTER_BLOCK + 4 * index, "RO", 0xFFFFFFFF, 0, dynamic=True))
    registers.append(Register("COUNTER_CLEAR", 0x33C, "WO", 0x1, 0))
    defaults = SlotConfig()
    for slot in range(SLOT_COUNT):
        prefix = f"SLOT{slot}_"
        registers += [
            Register(prefix + "CFG", slot_offset(slot, 0x00), "RW", 0x000113F3, defaults.cfg),
            Register(prefix + "WINDOW", slot_offset(slot, 0x04), "RW", 0xFFFFFFFF, defaults.window),
            Register(prefix + "SCORE_SCALE", slot_offset(slot, 0x08), "RW", 0xFFFFFFFF, defaults.score_scale),
            Register(prefix + "K_SCALE", slot_offset(slot, 0x0C), "RW", 0xFFFFFFFF, defaults.k_scale),
            Register(prefix + "V_SCALE", slot_offset(slot, 0x10), "RW", 0xFFFFFFFF, defaults.v_scale),
            Register(prefix + "K_INV_SCALE", slot_offset(slot, 0x14), "RW", 0xFFFFFFFF, defaults.k_inv_scale),
            Register(prefix + "V_INV_SCALE", slot_offset(slot, 0x18), "RW", 0xFFFFFFFF, defaults.v_inv_scale),
            Register(prefix + "COMMIT", slot_offset(slot, 0x1C), "WO", 0, 0),
            Register(prefix + "GENERATION", slot_offset(slot, 0x20), "RO", 0xFFFF, 0),
        ]
    return {register.offset: register for register in registers}


SLOT_FIELDS = ["cfg", "window", "score_scale", "k_scale", "v_scale", "k_inv_scale", "v_inv_scale"]


def err_info(status, queue, own=0):
    """ERR_INFO word: status, queue, and the own status of a lost record."""
    return (status & 0xFF) | (queue & 0x3) << ERR_INFO_QUEUE_SHIFT | (own & 0xFF) << ERR_INFO_OWN_SHIFT


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


class RegisterFile:
    """Register values as the host sees them while no job runs.

    Registers marked dynamic change with traffic; expected() returns a care
    mask of 0 for them unless the engine is idle with every ring empty.
    """

    def __init__(self, build=DEFAULT_BUILD):
        self.build = build
        self.map = register_map(build)
        self.reset()

    def reset(self):
        self.values = {offset: register.reset for offset, register in self.map.items()}
        self.active = [SlotConfig() for _ in range(SLOT_COUNT)]

    def lookup(self, name):
        for register in self.map.values():
            if register.name == name:
                return register
        raise KeyError(name)

    def read(self, offset):
        """Read data and PSLVERR of one access."""
        # An unaligned address is not listed, so it answers with PSLVERR
        register = self.map.get(offset)
        if register is None:
            return 0, True
        # Read a write-only register as 0 without error
        if register.access == "WO":
            return 0, False
        return self.values[offset] & register.mask, False

    def write(self, offset, data, strobe=0xF):
        """Apply one write; returns PSLVERR."""
        register = self.map.get(offset)
        if register is None:
            return True
        if register.access == "RO":
            return False
        if register.access == "WO":
            self._command(register, data, strobe)
            return False
        # Apply PSTRB to W1C bits as to RW bits
        enabled = strobe_mask(strobe) & register.mask
        if register.access == "W1C":
            self.values[offset] &= ~(data & enabled)
            return False
        if register.name.endswith("CTRL") and register.name.startswith("RING"):
            # A drain or abort request on an idle empty ring finishes at once
            pause = data & enabled & RING_PAUSE
            kept = self.values[offset] & ~enabled & RING_PAUSE
            self.values[offset] = pause | kept
            if data & enabled & RING_DRAIN:
                self.values[offset] |= RING_PAUSE
                self.values[0x020] |= 1 << (IRQ_DRAINED_SHIFT + (offset - RING_BLOCK) // RING_STRIDE)
            return False
        self.values[offset] = (self.values[offset] & ~enabled) | (data & enabled)
        return False

    def _command(self, register, data, strobe):
        if register.name == "COUNTER_CLEAR":
            if data & 1:
                for name in COUNTERS:
                    self.values[self.lookup(name).offset] = 0
            return
        if register.name.endswith("COMMIT"):
            slot = (register.offset - SLOT_BLOCK) // SLOT_STRIDE
            base = slot_offset(slot, 0)
            words = {name: self.values[base + 4 * index] for index, name in enumerate(SLOT_FIELDS)}
            generation_offset = slot_offset(slot, 0x20)
            generation = (self.values[generation_offset] + 1) & 0xFFFF
            self.values[generation_offset] = generation
            self.active[slot] = SlotConfig(**words, generation=generation)

    def record_written(self, record, lost=False):
        """Apply the end of one record write; lost when its write response was an error.

        A lost record counts once in JOBS_DONE, JOBS_FAILED and RECORDS_LOST,
        raises COMPLETION and ERROR, leaves status 8 with its own status in
        ERR_INFO and its completion-ring index in ERR_SLOT.
        """
        failed = lost or record.status != Status.SUCCESS
        size = self.lookup("CRING_SIZE").offset
        tail = self.lookup("CRING_TAIL").offset
        entries = 1 << min(max(self.values[size] & 0x1F, 1), 16)
        slot = self.values[tail] % entries
        self.values[tail] = (slot + 1) % entries
        self._count("JOBS_DONE")
        if failed:
            self._count("JOBS_FAILED")
        self.values[0x020] |= IRQ_COMPLETION | (IRQ_ERROR if failed else 0)
        if lost:
            self._count("RECORDS_LOST")
            self.values[0x028] = err_info(Status.RECORD_LOST, record.queue, record.status)
            self.values[0x030] = slot
        elif failed:
            self.values[0x028] = err_info(record.status, record.queue)
        if failed:
            self.values[0x02C] = (record.tag & 0xFFFF) | (record.ring_index & 0xFFFF) << 16

    def _count(self, name):
        offset = self.lookup(name).offset
        self.values[offset] = (self.values[offset] + 1) & 0xFFFFFFFF

    def expected(self, offset, idle=True):
        """Expected read data, care mask and PSLVERR."""
        value, error = self.read(offset)
        register = self.map.get(offset)
        if register is None or not register.dynamic:
            return value, 0xFFFFFFFF, error
        if not idle:
            return value, 0, error
        if register.name == "STATUS" or register.name.endswith("_STATUS") and register.name.startswith("RING"):
            return self._idle_status(register), 0xFFFFFFFF, error
        if register.name in COUNTERS:
            return value, 0, error
        return value, 0xFFFFFFFF, error

    def _idle_status(self, register):
        if register.name == "STATUS":
            return 1
        queue = (register.offset - RING_BLOCK) // RING_STRIDE
        head = self.values[ring_offset(queue, 0x0C)]
        tail = self.values[ring_offset(queue, 0x10)]
        paused = self.values[ring_offset(queue, 0x18)] & RING_PAUSE
        return paused | (RING_EMPTY if head == tail else 0)

    @property
    def irq(self):
        return bool(self.values[0x020] & self.values[0x024])

    def engine_state(self):
        return EngineState(
            kv_base=(self.values[0x014] << 32) | (self.values[0x010] & 0xFFFFFFC0),
            frame_shift=self.values[0x018] & 0x3F,
            slots=[SlotConfig(**vars(slot)) for slot in self.active],
            build=self.build,
        )
