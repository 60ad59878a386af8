"""Register bank smoke tests, expected values from the register map."""

import cocotb
from cocotb.triggers import FallingEdge

from ctrl_env import (
    COUNTER_CLEAR,
    COUNTERS,
    CRING_BASE_HI,
    CRING_BASE_LO,
    CRING_HEAD,
    CRING_SIZE,
    CRING_TAIL,
    CTRL,
    ERR_INFO,
    ERR_SLOT,
    ERR_TAG,
    FP32_ONE,
    FRAME_SHIFT,
    ID,
    IRQ_COMPLETION,
    IRQ_ENABLE,
    IRQ_ERROR,
    IRQ_STATUS,
    KV_BASE_HI,
    KV_BASE_LO,
    OP_INVAL_SEQ,
    PARAMS,
    SLOT,
    STATUS,
    ST_STALE_SLOT,
    ST_SUCCESS,
    Apb,
    Commands,
    DescMemory,
    RecordMemory,
    attention_desc,
    ring_reg,
    slot_reg,
    start,
    wait_for,
)

# Default build: LANES 512, MAX_HEAD_DIM 256, MAX_BURSTS 8, BTC_ENTRIES 256
PARAMS_DEFAULT = 9 | (8 << 8) | (8 << 16) | (8 << 24)


def reset_values():
    values = {
        ID: 0x534B5041,
        PARAMS: PARAMS_DEFAULT,
        CTRL: 0,
        STATUS: 1,
        KV_BASE_LO: 0,
        KV_BASE_HI: 0,
        FRAME_SHIFT: 13,
        IRQ_STATUS: 0,
        IRQ_ENABLE: 0,
        ERR_INFO: 0,
        ERR_TAG: 0,
        ERR_SLOT: 0,
        CRING_BASE_LO: 0,
        CRING_BASE_HI: 0,
        CRING_SIZE: 4,
        CRING_HEAD: 0,
        CRING_TAIL: 0,
        COUNTER_CLEAR: 0,
    }
    for queue in range(4):
        values.update(
            {
                ring_reg(queue, "BASE_LO"): 0,
                ring_reg(queue, "BASE_HI"): 0,
                ring_reg(queue, "SIZE"): 4,
                ring_reg(queue, "HEAD"): 0,
                ring_reg(queue, "TAIL"): 0,
                ring_reg(queue, "WEIGHT"): 1,
                ring_reg(queue, "CTRL"): 0,
                ring_reg(queue, "STATUS"): 0x8,
            }
        )
    for offset in COUNTERS.values():
        values[offset] = 0
    for slot in range(8):
        values.update(
            {
                slot_reg(slot, "CFG"): 0x1,
                slot_reg(slot, "WINDOW"): 0,
                slot_reg(slot, "SCORE_SCALE"): FP32_ONE,
                slot_reg(slot, "K_SCALE"): FP32_ONE,
                slot_reg(slot, "V_SCALE"): FP32_ONE,
                slot_reg(slot, "K_INV_SCALE"): FP32_ONE,
                slot_reg(slot, "V_INV_SCALE"): FP32_ONE,
                slot_reg(slot, "COMMIT"): 0,
                slot_reg(slot, "GENERATION"): 0,
            }
        )
    return values


UNMAPPED = [
    0x002,
    0x01C,
    0x034,
    0x0FC,
    0x180,
    0x1FC,
    0x214,
    0x2FC,
    0x32C,
    0x338,
    0x340,
    0x3FC,
    0x424,
    0x43C,
    0x5E4,
    0x600,
    0xFFC,
]

# Writable registers: written value and what reads back
RW_CASES = [
    (KV_BASE_LO, 0xFFFFFFFF, 0xFFFFFFC0),
    (KV_BASE_HI, 0xFFFFFFFF, 0xFFFFFFFF),
    (FRAME_SHIFT, 0xFFFFFFFF, 0x3F),
    (IRQ_ENABLE, 0xFFFFFFFF, 0xF3),
    (CRING_BASE_LO, 0xFFFFFFFF, 0xFFFFFFC0),
    (CRING_BASE_HI, 0xFFFFFFFF, 0xFFFFFFFF),
    (CRING_SIZE, 0xFFFFFFFF, 0x1F),
    (CRING_HEAD, 0xFFFFFFFF, 0xFFFF),
    (ring_reg(2, "BASE_LO"), 0xFFFFFFFF, 0xFFFFFFC0),
    (ring_reg(2, "BASE_HI"), 0xFFFFFFFF, 0xFFFFFFFF),
    (ring_reg(2, "SIZE"), 0xFFFFFFFF, 0x1F),
    (ring_reg(2, "WEIGHT"), 0xFFFFFFFF, 0xFF),
    (ring_reg(2, "CTRL"), 0x1, 0x1),
    (slot_reg(5, "CFG"), 0xFFFFFFFF, 0x000113F3),
    (slot_reg(5, "WINDOW"), 0xFFFFFFFF, 0xFFFFFFFF),
    (slot_reg(5, "SCORE_SCALE"), 0x12345678, 0x12345678),
    (slot_reg(5, "K_SCALE"), 0x9ABCDEF0, 0x9ABCDEF0),
    (slot_reg(5, "V_SCALE"), 0x0F0F0F0F, 0x0F0F0F0F),
    (slot_reg(5, "K_INV_SCALE"), 0xF0F0F0F0, 0xF0F0F0F0),
    (slot_reg(5, "V_INV_SCALE"), 0x55AA55AA, 0x55AA55AA),
]

READ_ONLY = [ID, PARAMS, STATUS, ERR_INFO, ERR_TAG, ERR_SLOT, CRING_TAIL, ring_reg(1, "HEAD"), ring_reg(1, "STATUS"), slot_reg(6, "GENERATION")] + list(
    COUNTERS.values()
)


def active_slot(dut, slot):
    return SLOT.unpack((int(dut.cfg_slot.value) >> (SLOT.width * slot)) & ((1 << SLOT.width) - 1))


def generation(dut, slot):
    return (int(dut.cfg_slot_gen.value) >> (16 * slot)) & 0xFFFF


@cocotb.test()
async def reset_values_and_timing(dut):
    """Every register reads its reset value with one wait state; first access right after reset."""
    await start(dut)
    apb = Apb(dut)

    # The first access begins in the first cycle after reset
    value = await apb.read(ID)
    assert value == 0x534B5041, f"ID 0x{value:08x}"
    dut._log.info("first access after reset returned ID 0x%08x", value)

    values = reset_values()
    for addr, expected in sorted(values.items()):
        got = await apb.read(addr)
        assert got == expected, f"reset value of 0x{addr:03x}: 0x{got:08x}, expected 0x{expected:08x}"
    dut._log.info("%d registers hold their reset values", len(values))


@cocotb.test()
async def unmapped_addresses(dut):
    """Unlisted addresses answer PSLVERR, read 0 and change nothing."""
    await start(dut)
    apb = Apb(dut)
    values = reset_values()
    for addr in UNMAPPED:
        got = await apb.read(addr, expect_error=True)
        assert got == 0, f"unmapped read 0x{addr:03x} returned 0x{got:08x}"
        await apb.write(addr, 0xFFFFFFFF, expect_error=True)
    dut._log.info("%d unmapped addresses raised PSLVERR", len(UNMAPPED))

    # Nothing changed anywhere
    for addr, expected in sorted(values.items()):
        got = await apb.read(addr)
        assert got == expected, f"0x{addr:03x} changed to 0x{got:08x} by an unmapped write"
    dut._log.info("no register changed")


@cocotb.test()
async def read_write_access(dut):
    """RW registers keep their defined bits, PSTRB selects bytes, RO writes are ignored."""
    await start(dut)
    apb = Apb(dut)
    values = reset_values()
    for addr, data, expected in RW_CASES:
        await apb.write(addr, data)
        got = await apb.read(addr)
        assert got == expected, f"0x{addr:03x} wrote 0x{data:08x}, read 0x{got:08x}, expected 0x{expected:08x}"
    dut._log.info("%d RW registers read back their defined bits", len(RW_CASES))

    # Byte strobes
    await apb.write(KV_BASE_HI, 0x12345678, strobe=0b0101)
    got = await apb.read(KV_BASE_HI)
    assert got == 0xFF34FF78, f"PSTRB 0101 gave 0x{got:08x}"
    await apb.write(ring_reg(0, "TAIL"), 0xABCD, strobe=0b0010)
    got = await apb.read(ring_reg(0, "TAIL"))
    assert got == 0xAB00, f"TAIL with PSTRB 0010 gave 0x{got:04x}"
    await apb.write(ring_reg(0, "TAIL"), 0)
    await apb.write(slot_reg(4, "WINDOW"), 0xA5A5A5A5, strobe=0b1000)
    got = await apb.read(slot_reg(4, "WINDOW"))
    assert got == 0xA5000000, f"slot WINDOW with PSTRB 1000 gave 0x{got:08x}"
    dut._log.info("byte strobes honoured")

    # Read-only registers ignore writes without error
    for addr in READ_ONLY:
        before = await apb.read(addr)
        await apb.write(addr, 0x5A5A5A5A)
        after = await apb.read(addr)
        assert after == before or addr == COUNTERS["CYCLES"], f"RO 0x{addr:03x} changed 0x{before:08x} -> 0x{after:08x}"
        assert addr not in values or values[addr] == after, f"RO 0x{addr:03x} reads 0x{after:08x}"
    dut._log.info("%d read-only registers ignored writes", len(READ_ONLY))

    # CTRL.ENABLE
    await apb.write(CTRL, 0xFFFFFFFF)
    assert await apb.read(CTRL) == 1
    await apb.write(CTRL, 0)
    assert await apb.read(CTRL) == 0


@cocotb.test()
async def commit_and_generation(dut):
    """Shadow writes stay out of the active copy until COMMIT, which bumps GENERATION."""
    await start(dut)
    apb = Apb(dut)
    slot = 3
    before = active_slot(dut, slot)
    assert before["head_dim"] == 1 and before["score_scale"] == FP32_ONE and generation(dut, slot) == 0

    await apb.write(slot_reg(slot, "CFG"), 2 | (7 << 4) | (1 << 8) | (1 << 12) | (1 << 16))
    await apb.write(slot_reg(slot, "WINDOW"), 100)
    await apb.write(slot_reg(slot, "SCORE_SCALE"), 0x3E000000)
    await apb.write(slot_reg(slot, "K_SCALE"), 0x40000000)
    await apb.write(slot_reg(slot, "V_SCALE"), 0x40400000)
    await apb.write(slot_reg(slot, "K_INV_SCALE"), 0x3F000000)
    await apb.write(slot_reg(slot, "V_INV_SCALE"), 0x3EAAAAAB)
    assert active_slot(dut, slot) == before, "shadow write reached the active copy"
    assert await apb.read(slot_reg(slot, "GENERATION")) == 0
    dut._log.info("shadow written, active copy unchanged")

    await apb.write(slot_reg(slot, "COMMIT"), 0)
    active = active_slot(dut, slot)
    expected = dict(
        head_dim=2,
        group_m1=7,
        page=1,
        fp8=1,
        causal=1,
        window=100,
        score_scale=0x3E000000,
        k_scale=0x40000000,
        v_scale=0x40400000,
        k_inv_scale=0x3F000000,
        v_inv_scale=0x3EAAAAAB,
    )
    assert active == expected, f"active slot after commit {active}"
    assert generation(dut, slot) == 1
    assert await apb.read(slot_reg(slot, "GENERATION")) == 1
    assert await apb.read(slot_reg(slot, "CFG")) == 0x00011172
    for other in range(8):
        if other != slot:
            assert generation(dut, other) == 0, f"commit of slot {slot} moved slot {other}"
    dut._log.info("commit copied the shadow and set GENERATION to 1")

    # A later shadow write waits for the next commit
    await apb.write(slot_reg(slot, "WINDOW"), 200)
    assert active_slot(dut, slot)["window"] == 100
    await apb.write(slot_reg(slot, "COMMIT"), 0xFFFFFFFF, strobe=0)
    assert active_slot(dut, slot)["window"] == 200
    assert await apb.read(slot_reg(slot, "GENERATION")) == 2
    dut._log.info("second commit (no strobes) took the new window, GENERATION 2")


@cocotb.test()
async def counters(dut):
    """Counters count their events, FENCE_MAX keeps the largest and COUNTER_CLEAR zeroes all."""
    await start(dut)
    apb = Apb(dut)

    # Drive status pulses
    async def pulse(name, cycles, value=1):
        for _ in range(cycles):
            getattr(dut, name).value = value
            await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    await pulse("stat_read_beat", 5, 0b01)
    await pulse("stat_read_beat", 3, 0b11)
    await pulse("stat_write_beat", 4)
    await pulse("stat_btc_hit", 6)
    await pulse("stat_btc_miss", 2)
    for cycles in (100, 350, 50):
        dut.stat_fence_cycles.value = cycles
        await pulse("stat_fence_done", 1)

    expected = dict(R0_BEATS=8, R1_BEATS=3, W_BEATS=4, BTC_HITS=6, BTC_MISSES=2, FENCE_LAST=50, FENCE_MAX=350, CYCLES=0, JOBS_DONE=0, JOBS_FAILED=0)
    for name, value in expected.items():
        got = await apb.read(COUNTERS[name])
        assert got == value, f"{name} {got}, expected {value}"
    dut._log.info("event counters match")

    # CYCLES counts while ENABLE is set
    await apb.write(CTRL, 1)
    for _ in range(20):
        await FallingEdge(dut.clk)
    await apb.write(CTRL, 0)
    cycles = await apb.read(COUNTERS["CYCLES"])
    assert 20 <= cycles <= 30, f"CYCLES {cycles} for about 24 enabled cycles"
    dut._log.info("CYCLES counted %d enabled cycles", cycles)

    # Writing 0 does not clear, writing 1 does
    await apb.write(COUNTER_CLEAR, 0)
    assert await apb.read(COUNTERS["R0_BEATS"]) == 8
    await apb.write(COUNTER_CLEAR, 1)
    for name, offset in COUNTERS.items():
        got = await apb.read(offset)
        assert got == 0, f"{name} {got} after COUNTER_CLEAR"
    dut._log.info("COUNTER_CLEAR zeroed every counter")


@cocotb.test()
async def drain_abort_and_w1c(dut):
    """A drain of an empty ring pauses it and raises DRAINED; IRQ_STATUS is write-1-to-clear."""
    await start(dut)
    apb = Apb(dut)
    await apb.write(IRQ_ENABLE, 0xF3)
    await apb.write(CTRL, 1)
    for queue in (1, 3):
        await apb.write(ring_reg(queue, "CTRL"), 0x2)
        for _ in range(4):
            await FallingEdge(dut.clk)
        ctrl = await apb.read(ring_reg(queue, "CTRL"))
        assert ctrl == 0x1, f"ring {queue} CTRL 0x{ctrl:x} after drain, expected PAUSE only"
        status = await apb.read(ring_reg(queue, "STATUS"))
        assert status == 0x9, f"ring {queue} STATUS 0x{status:x}, expected PAUSED and EMPTY"
    irq_status = await apb.read(IRQ_STATUS)
    assert irq_status == (1 << 5) | (1 << 7), f"IRQ_STATUS 0x{irq_status:02x}"
    assert int(dut.irq.value) == 1
    dut._log.info("drains of rings 1 and 3 paused them and raised DRAINED")

    # Write 0 changes nothing, write 1 clears only its bit
    await apb.write(IRQ_STATUS, 0)
    assert await apb.read(IRQ_STATUS) == 0xA0
    await apb.write(IRQ_STATUS, 1 << 5)
    assert await apb.read(IRQ_STATUS) == 0x80
    assert int(dut.irq.value) == 1
    await apb.write(IRQ_ENABLE, 0x7F)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0, "irq high with its status bit disabled"
    await apb.write(IRQ_STATUS, 0xFF)
    assert await apb.read(IRQ_STATUS) == 0
    dut._log.info("IRQ_STATUS write-1-to-clear and irq follow IRQ_ENABLE")

    # Abort of an empty ring ends at once
    await apb.write(ring_reg(0, "CTRL"), 0x4)
    for _ in range(4):
        await FallingEdge(dut.clk)
    assert await apb.read(ring_reg(0, "STATUS")) == 0x8
    assert await apb.read(ring_reg(0, "CTRL")) == 0
    dut._log.info("abort of an empty ring finished")


@cocotb.test()
async def completion_and_error_bits(dut):
    """COMPLETION and ERROR are separate sticky bits, each cleared only by its own write of 1."""
    await start(dut, seed=13)
    apb = Apb(dut)
    descriptors = DescMemory(dut)
    records = RecordMemory(dut)
    Commands(dut)
    ring_base = 0x10000
    await apb.write(CRING_BASE_LO, 0x0010_0000)
    await apb.write(ring_reg(0, "BASE_LO"), ring_base)
    await apb.write(IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    await apb.write(CTRL, 1)

    async def complete(index, fields, status):
        descriptors.put(ring_base + 64 * index, fields)
        await apb.write(ring_reg(0, "TAIL"), index + 1)
        await wait_for(dut, lambda: len(records.records) > index, 2000, f"record {index}")
        assert records.records[index]["status"] == status, records.records[index]
        for _ in range(4):
            await FallingEdge(dut.clk)

    # A successful invalidation raises COMPLETION alone
    await complete(0, dict(opcode=OP_INVAL_SEQ, tag=0x40, seq_id=9), ST_SUCCESS)
    status = await apb.read(IRQ_STATUS)
    assert status == IRQ_COMPLETION, f"IRQ_STATUS 0x{status:02x} after a successful record"
    assert int(dut.irq.value) == 1, "irq low with COMPLETION enabled"
    await apb.write(IRQ_STATUS, IRQ_COMPLETION)
    assert await apb.read(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0, "irq high after COMPLETION was cleared"
    dut._log.info("a successful record raised COMPLETION only")

    # A failed descriptor raises both, and clearing ERROR keeps COMPLETION
    await complete(1, attention_desc(tag=0x41, generation=5), ST_STALE_SLOT)
    status = await apb.read(IRQ_STATUS)
    assert status == IRQ_COMPLETION | IRQ_ERROR, f"IRQ_STATUS 0x{status:02x} after a failed record"
    await apb.write(IRQ_STATUS, IRQ_ERROR)
    status = await apb.read(IRQ_STATUS)
    assert status == IRQ_COMPLETION, f"IRQ_STATUS 0x{status:02x} after clearing ERROR"
    assert int(dut.irq.value) == 1, "irq low with COMPLETION still set"
    await apb.write(IRQ_STATUS, IRQ_COMPLETION)
    assert await apb.read(IRQ_STATUS) == 0
    dut._log.info("a failed record raised both bits and each cleared alone")
