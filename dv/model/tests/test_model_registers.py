"""Register map self-tests."""

from sk_model import DEFAULT_BUILD, SMALL_BUILD, RegisterFile, SlotConfig, register_map

UNMAPPED = [0x01C, 0x034, 0x0FC, 0x120 + 0x60 + 0x20, 0x214, 0x2FC, 0x32C, 0x338, 0x424, 0x43C, 0x5E4, 0x600, 0xFFC, 0x001, 0x102]


def test_reset_values():
    registers = RegisterFile()
    expected = {
        0x000: 0x534B5041,
        0x004: 0x08080809,
        0x008: 0,
        0x018: 13,
        0x108: 4,
        0x114: 1,
        0x11C: 0x8,
        0x208: 4,
        0x400: 0x00000001,
        0x408: 0x3F800000,
        0x5D8: 0x3F800000,
        0x5E0: 0,
    }
    print("reset values of a sample of registers")
    for offset, value in expected.items():
        data, care, error = registers.expected(offset)
        assert not error and data & care == value & care, hex(offset)
    assert RegisterFile(SMALL_BUILD).read(0x004)[0] == 0x04010606
    assert DEFAULT_BUILD.params_word == 0x08080809


def test_unmapped_addresses():
    registers = RegisterFile()
    mapped = register_map()
    print(f"{len(mapped)} mapped offsets, every other word address answers PSLVERR")
    assert len(mapped) == 12 + 4 * 8 + 5 + 12 + 8 * 9
    assert mapped[0x030].name == "ERR_SLOT" and mapped[0x328].name == "RECORDS_LOST"
    for offset in list(range(0, 0x1000, 4)) + UNMAPPED:
        data, error = registers.read(offset)
        assert error == (offset not in mapped), hex(offset)
        if error:
            assert data == 0
            assert registers.write(offset, 0xFFFFFFFF)
    assert registers.values == RegisterFile().values


def test_access_types():
    registers = RegisterFile()
    print("RO ignores writes, RW honours PSTRB and masks, W1C clears")
    assert not registers.write(0x000, 0)
    assert registers.read(0x000)[0] == 0x534B5041
    registers.write(0x010, 0xFFFFFFFF)
    assert registers.read(0x010)[0] == 0xFFFFFFC0
    registers.write(0x014, 0x12345678, strobe=0b0101)
    assert registers.read(0x014)[0] == 0x00340078
    registers.write(0x018, 0xFF)
    assert registers.read(0x018)[0] == 0x3F
    registers.write(0x024, 0xFFFFFFFF)
    assert registers.read(0x024)[0] == 0xF3
    registers.values[0x020] = 0xF3
    assert registers.irq
    registers.write(0x020, 0x12)
    assert registers.read(0x020)[0] == 0xE1
    registers.write(0x020, 0xFF, strobe=0)
    assert registers.read(0x020)[0] == 0xE1
    assert registers.read(0x33C) == (0, False)


def test_slot_commit():
    registers = RegisterFile()
    config = SlotConfig.make(head_dim=256, group=8, page=64, fp8=True, causal=True, window=100)
    base = 0x400 + 0x40 * 3
    print("shadow reads back, COMMIT copies it and counts the generation")
    registers.write(base + 0x00, config.cfg | 0xFFFE0C0C)
    registers.write(base + 0x04, 100)
    assert registers.read(base)[0] == config.cfg
    assert registers.active[3].cfg == 0x00000001
    registers.write(base + 0x1C, 0, strobe=0)
    assert registers.read(base + 0x20)[0] == 1
    assert registers.active[3].cfg == config.cfg and registers.active[3].window == 100
    assert registers.engine_state().slots[3].generation == 1
    for _ in range(0xFFFF):
        registers.write(base + 0x1C, 1)
    assert registers.read(base + 0x20)[0] == 0


def test_counters_and_ring_control():
    registers = RegisterFile()
    registers.values[0x310] = 5
    registers.write(0x33C, 0)
    assert registers.read(0x310)[0] == 5
    registers.write(0x33C, 1)
    assert registers.read(0x310)[0] == 0
    print("ring pause and a drain of an empty ring")
    registers.write(0x118, 0x1)
    assert registers.expected(0x11C)[0] == 0x9
    registers.write(0x138, 0x2)
    assert registers.read(0x138)[0] == 0x1
    assert registers.read(0x020)[0] == 0x20
    registers.write(0x110, 3)
    assert registers.expected(0x11C)[0] == 0x1
