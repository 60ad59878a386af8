"""Reset tests of sk_top."""

import cocotb
import pytest

from sk_tb import host as regs
from sk_tb.env import TopEnv
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb

ONE = 0x3F800000
UNMAPPED = (0x01C, 0x030, 0x0FC, 0x180, 0x214, 0x2FC, 0x328, 0x338, 0x340, 0x424, 0x43C, 0x600, 0xFFC)


def reset_values():
    """Every register with a reset value in the register map."""
    values = {
        regs.REG_CTRL: 0,
        regs.REG_KV_BASE_LO: 0,
        regs.REG_KV_BASE_HI: 0,
        regs.REG_FRAME_SHIFT: 13,
        regs.REG_IRQ_STATUS: 0,
        regs.REG_IRQ_ENABLE: 0,
        regs.REG_ERR_INFO: 0,
        regs.REG_ERR_TAG: 0,
        regs.REG_CRING_BASE_LO: 0,
        regs.REG_CRING_BASE_HI: 0,
        regs.REG_CRING_SIZE: 4,
        regs.REG_CRING_HEAD: 0,
        regs.REG_CRING_TAIL: 0,
    }
    for queue in range(regs.RING_COUNT):
        values[regs.ring_register(queue, regs.RING_BASE_LO)] = 0
        values[regs.ring_register(queue, regs.RING_BASE_HI)] = 0
        values[regs.ring_register(queue, regs.RING_SIZE)] = 4
        values[regs.ring_register(queue, regs.RING_HEAD)] = 0
        values[regs.ring_register(queue, regs.RING_TAIL)] = 0
        values[regs.ring_register(queue, regs.RING_WEIGHT)] = 1
        values[regs.ring_register(queue, regs.RING_CTRL)] = 0
        values[regs.ring_register(queue, regs.RING_STATUS)] = regs.RING_STATUS_EMPTY
    for index in range(10):
        values[regs.REG_CYCLES + 4 * index] = 0
    for slot in range(regs.SLOT_COUNT):
        values[regs.slot_register(slot, regs.SLOT_CFG)] = 1
        values[regs.slot_register(slot, regs.SLOT_WINDOW)] = 0
        for offset in (regs.SLOT_SCORE_SCALE, regs.SLOT_K_SCALE, regs.SLOT_V_SCALE, regs.SLOT_K_INV_SCALE, regs.SLOT_V_INV_SCALE):
            values[regs.slot_register(slot, offset)] = ONE
        values[regs.slot_register(slot, regs.SLOT_GENERATION)] = 0
    return values


def expected_params():
    lanes = plusarg_int("sk_lanes", 512)
    head_dim = plusarg_int("sk_max_head_dim", 256)
    bursts = plusarg_int("sk_max_bursts", 8)
    entries = plusarg_int("sk_btc_entries", 256)
    return (lanes.bit_length() - 1) | ((head_dim.bit_length() - 1) << 8) | (bursts << 16) | ((entries.bit_length() - 1) << 24)


async def check_reset_values(env):
    mismatches = []
    for address, expected in reset_values().items():
        value = await env.apb.read(address)
        if value != expected:
            mismatches.append(f"0x{address:03x} reads 0x{value:08x}, reset value 0x{expected:08x}")
    status = await env.apb.read(regs.REG_STATUS)
    if not status & regs.STATUS_IDLE:
        mismatches.append(f"STATUS 0x{status:08x} without IDLE after reset")
    for line in mismatches:
        env.log.error("%s", line)
    assert not mismatches, f"{len(mismatches)} registers differ from their reset values"
    env.log.info("%d registers hold their reset values", len(reset_values()) + 1)


@cocotb.test()
async def reset_from_random_state(dut):
    env = await TopEnv(dut).start(reset_cycles=24)
    assert await env.apb.read(regs.REG_ID) == regs.ID_VALUE
    params = await env.apb.read(regs.REG_PARAMS)
    assert params == expected_params(), f"PARAMS 0x{params:08x}, expected 0x{expected_params():08x}"
    await check_reset_values(env)

    # Check that nothing moves without a doorbell
    await env.apb.write(regs.REG_CTRL, regs.CTRL_ENABLE)
    await env.cycles(500)
    for port in env.mem.ports:
        assert not port.log, f"{port.name} issued {len(port.log)} bursts with every ring empty"
    assert not int(dut.irq.value)
    env.log.info("no traffic and no interrupt in 500 idle cycles")
    await env.finish()


@cocotb.test()
async def unmapped_addresses(dut):
    env = await TopEnv(dut).start()
    for address in UNMAPPED:
        access = await env.apb.write_status(address, 0xFFFFFFFF)
        assert access.error, f"write to unmapped 0x{address:03x} without PSLVERR"
        access = await env.apb.read_status(address)
        assert access.error and access.data == 0, f"read of unmapped 0x{address:03x}: {access}"
    await check_reset_values(env)
    env.log.info("%d unmapped addresses answer PSLVERR and change nothing", len(UNMAPPED))
    await env.finish()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    env = await TopEnv(dut).start()
    for length in (2, 3, 17):
        await env.apb.write(regs.REG_KV_BASE_LO, 0x12345640)
        await env.apb.write(regs.slot_register(3, regs.SLOT_WINDOW), 77)
        tasks = []
        await env.reset(length, before_release=lambda: tasks.append(env.apb.start_write(regs.ring_register(1, regs.RING_TAIL), 1)))
        await tasks[0]
        assert env.apb.accesses[-1].wait_states == 1

        # Check that the doorbell took effect and everything else is back at reset
        status = await env.apb.read(regs.ring_register(1, regs.RING_STATUS))
        assert not status & regs.RING_STATUS_EMPTY, f"ring 1 STATUS 0x{status:x} after a first-cycle doorbell"
        assert await env.apb.read(regs.REG_KV_BASE_LO) == 0
        assert await env.apb.read(regs.slot_register(3, regs.SLOT_WINDOW)) == 0
        env.log.info("reset of %d cycles: first-cycle doorbell taken", length)
        await env.reset(4)
    await check_reset_values(env)
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_reset(config):
    run_cocotb("test_reset", config, seed=1)
