"""Validation order, failure statuses, copy and compress."""

import numpy as np
import pytest
from model_setup import Scene

from sk_model import (
    SMALL_BUILD,
    BlockEntry,
    CopyDescriptor,
    Descriptor,
    PageFormat,
    Record,
    SlotConfig,
    Status,
    compare_job,
    decode_plane,
    read_array,
)


def attention_scene(fp8=False, head_dim=64, page=16, tokens=64, formats=None, seed=2):
    scene = Scene(seed=seed)
    scene.configure(0, head_dim=head_dim, group=2, page=page, fp8=fp8)
    sequence = scene.sequence(0, tokens, formats)
    return scene, sequence


def run_status(scene, descriptor):
    result = scene.engine.run(descriptor)
    return result.status, result


def test_opcode_before_generation():
    scene, sequence = attention_scene()
    print("unknown opcodes give bad descriptor, whatever the generation")
    for opcode in (0, 6, 0x41, 0xFF):
        raw = bytearray(64)
        raw[0] = opcode
        raw[2:4] = (0x1234).to_bytes(2, "little")
        raw[4:6] = (77).to_bytes(2, "little")
        result = scene.engine.run(bytes(raw), queue=2, ring_index=9)
        assert result.status == Status.BAD_DESCRIPTOR
        assert result.record.tag == 77 and result.record.queue == 2 and result.record.ring_index == 9


def test_stale_before_field_checks():
    scene, sequence = attention_scene()
    descriptor, _, _ = scene.job(0, sequence, 0, 0, 16, 0, generation=scene.state.slots[0].generation + 1)
    print("a stale generation wins over a bad field")
    assert run_status(scene, descriptor)[0] == Status.STALE_SLOT
    descriptor.generation = scene.state.slots[0].generation
    assert run_status(scene, descriptor)[0] == Status.BAD_DESCRIPTOR


@pytest.mark.parametrize(
    "change",
    [
        {"qtok": 0},
        {"qtok": 17},
        {"qtok": 16, "slot_group": 5},
        {"start": 20, "end": 19},
        {"new_rows": 17, "qpos0": 0, "end": 64},
        {"new_rows": 2, "start": 10, "qpos0": 9},
        {"new_rows": 2, "end": 30, "qpos0": 29},
        {"q_addr_offset": 32},
        {"out_addr_offset": 2},
        {"lse_addr_offset": 4},
        {"bt_addr_offset": 8},
        {"new_addr_offset": 16},
        {"slot_cfg": 0x3},
        {"slot_cfg": 0x300},
        {"slot_cfg": 0x2, "small": True},
    ],
)
def test_bad_descriptor(change):
    change = dict(change)
    scene, sequence = attention_scene()
    if change.pop("small", False):
        scene.state.build = SMALL_BUILD
    if "slot_group" in change:
        scene.configure(0, head_dim=64, group=change.pop("slot_group"), page=16)
    if "slot_cfg" in change:
        config = SlotConfig(**vars(scene.state.slots[0]))
        config.cfg = change.pop("slot_cfg")
        scene.engine.commit(0, config)
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 64, 40)
    for name, value in change.items():
        if name.endswith("_offset"):
            field = name[: -len("_offset")]
            setattr(descriptor, field, getattr(descriptor, field) + value)
        else:
            setattr(descriptor, name, value)
    print(f"bad descriptor: {change}")
    status, result = run_status(scene, descriptor)
    assert status == Status.BAD_DESCRIPTOR
    assert result.writes == []


def test_group_times_qtok_limit():
    scene = Scene()
    scene.configure(0, head_dim=64, group=4, page=16)
    sequence = scene.sequence(0, 32)
    descriptor, _, _ = scene.job(0, sequence, 16, 0, 32, 16)
    print("G x qtok of exactly 64 is accepted")
    assert run_status(scene, descriptor)[0] == Status.SUCCESS


def test_invalid_translation():
    scene, sequence = attention_scene(tokens=64)
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 40, 39)
    print("an invalid entry beyond the range is never looked up")
    scene.set_entry(sequence, 3, BlockEntry(valid=False))
    assert run_status(scene, descriptor)[0] == Status.SUCCESS
    print("an invalid entry inside the range fails the job")
    scene.set_entry(sequence, 1, BlockEntry(valid=False, page=5))
    status, result = run_status(scene, descriptor)
    assert status == Status.INVALID_TRANSLATION
    assert result.writes == [] and {access.kind for access in result.unspecified} == {"output", "lse"}


@pytest.mark.parametrize(
    "fp8, entry_format",
    [(False, PageFormat.FP8), (False, PageFormat.RESERVED), (True, PageFormat.BF16), (True, PageFormat.COMPRESSED)],
)
def test_format_mismatch(fp8, entry_format):
    scene, sequence = attention_scene(fp8=fp8)
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 40, 39)
    entry = sequence.entries[1]
    scene.set_entry(sequence, 1, BlockEntry(valid=True, format=entry_format, page=entry.page))
    print(f"slot fp8={fp8} meets a {PageFormat(entry_format).name} entry")
    assert run_status(scene, descriptor)[0] == Status.FORMAT_MISMATCH


def test_append_into_compressed_page():
    scene, sequence = attention_scene(formats={0: PageFormat.COMPRESSED, 1: PageFormat.COMPRESSED})
    print("reading a compressed page is fine")
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 32, 20)
    assert run_status(scene, descriptor)[0] == Status.SUCCESS
    print("appending into one is a format mismatch")
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 32, 20, new_rows=1)
    status, result = run_status(scene, descriptor)
    assert status == Status.FORMAT_MISMATCH
    assert any(access.kind == "append" for access in result.unspecified)


def test_decode_error():
    scene, sequence = attention_scene(formats={1: PageFormat.COMPRESSED})
    entry = sequence.entries[1]
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 64, 63)
    print(f"V plane length cut from {entry.v_lines} to {entry.v_lines - 1} lines")
    scene.set_entry(sequence, 1, BlockEntry(valid=True, format=PageFormat.COMPRESSED, page=entry.page, k_lines=entry.k_lines, v_lines=entry.v_lines - 1))
    assert run_status(scene, descriptor)[0] == Status.DECODE_ERROR
    print("extra lines are harmless")
    scene.set_entry(sequence, 1, BlockEntry(valid=True, format=PageFormat.COMPRESSED, page=entry.page, k_lines=entry.k_lines + 4, v_lines=entry.v_lines))
    assert run_status(scene, descriptor)[0] == Status.SUCCESS


def test_several_failures_allow_each_status():
    scene, sequence = attention_scene(formats={2: PageFormat.COMPRESSED})
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 64, 63)
    scene.set_entry(sequence, 0, BlockEntry(valid=False))
    entry = sequence.entries[2]
    scene.set_entry(sequence, 2, BlockEntry(valid=True, format=PageFormat.COMPRESSED, page=entry.page, k_lines=1, v_lines=1))
    scene.set_entry(sequence, 3, BlockEntry(valid=True, format=PageFormat.FP8, page=9))
    status, result = run_status(scene, descriptor)
    print(f"failures in three blocks: {sorted(Status(code).name for code in result.statuses)}")
    assert status == Status.INVALID_TRANSLATION
    assert result.statuses == {Status.INVALID_TRANSLATION, Status.DECODE_ERROR, Status.FORMAT_MISMATCH}
    observed = Record(tag=descriptor.tag, status=Status.DECODE_ERROR)
    assert result.check_record(observed) == []


def test_copy():
    scene = Scene(frame_shift=13)
    source, target = 3, 7
    data = scene.rng.integers(0, 256, 8192, dtype=np.uint8).tobytes()
    scene.memory.write(scene.state.frame_address(source), data)
    print("copy of 5 K lines and 64 V lines")
    result = scene.engine.run(CopyDescriptor(opcode=2, tag=5, src_page=source, dst_page=target, k_lines=5, v_lines=64))
    assert result.status == Status.SUCCESS
    assert scene.memory.read(scene.state.frame_address(target), 320) == data[:320]
    assert scene.memory.read(scene.state.frame_address(target) + 320, 64) == bytes(64)
    assert scene.memory.read(scene.state.plane_address(target, 1), 4096) == data[4096:]
    assert compare_job(scene.memory, result) == []
    print("65 lines is more than half an 8 KiB frame")
    result = scene.engine.run(CopyDescriptor(opcode=2, tag=6, src_page=source, dst_page=target, k_lines=65))
    assert result.status == Status.BAD_DESCRIPTOR


def test_copy_failed():
    scene = Scene(frame_shift=13)
    source, target = 3, 7
    scene.memory.write(scene.state.frame_address(source), scene.rng.integers(0, 256, 8192, dtype=np.uint8).tobytes())
    result = scene.engine.run(CopyDescriptor(opcode=2, tag=9, src_page=source, dst_page=target, k_lines=64, v_lines=64))
    print("a copy that met an error response leaves its whole destination frame unspecified")
    failed = scene.engine.command_failed(result)
    assert failed.status == Status.BUS_ERROR and failed.writes == []
    assert failed.check_record(Record(tag=9, status=Status.BUS_ERROR)) == []
    assert failed.check_record(Record(tag=9, status=Status.SUCCESS)) != []
    start = scene.state.frame_address(target)
    assert (start, start + 8192) in [(access.address, access.end) for access in failed.unspecified]


@pytest.mark.parametrize("kind", ["gaussian", "wild"])
def test_compress(kind):
    scene = Scene()
    scene.configure(1, head_dim=128, page=32)
    config = scene.state.slots[1]
    elements = config.page * config.head_dim
    if kind == "gaussian":
        planes = np.stack([scene.rng.standard_normal(elements), scene.rng.standard_normal(elements)])
        planes = planes.astype(np.float32).view(np.uint32) >> 16
    else:
        planes = scene.rng.integers(0, 1 << 16, (2, elements))
    planes = planes.astype(np.uint16)
    for plane in (0, 1):
        scene.memory.write(scene.state.plane_address(4, plane), planes[plane].astype("<u2").tobytes())
    descriptor = CopyDescriptor(opcode=3, tag=8, slot=1, generation=config.generation, src_page=4, dst_page=6)
    result = scene.engine.run(descriptor)
    record = result.record
    print(f"compress {kind}: format {record.result_format}, lines {record.k_lines}/{record.v_lines}")
    assert result.status == Status.SUCCESS
    if kind == "gaussian":
        assert record.result_format == PageFormat.COMPRESSED
        for plane, lines in ((0, record.k_lines), (1, record.v_lines)):
            stream = scene.memory.read(scene.state.plane_address(6, plane), 64 * lines)
            assert (decode_plane(stream, elements) == planes[plane]).all()
    else:
        assert record.result_format == PageFormat.BF16
        assert record.k_lines == record.v_lines == 2 * elements // 64
        copied = read_array(scene.memory, scene.state.plane_address(6, 0), "<u2", (elements,))
        assert (copied == planes[0]).all()

    print("compress validation")
    descriptor.generation += 1
    assert scene.engine.run(descriptor).status == Status.STALE_SLOT
    descriptor.generation -= 1
    bad = SlotConfig(**vars(config))
    bad.cfg |= 0x3
    scene.engine.commit(1, bad)
    descriptor.generation = scene.state.slots[1].generation
    assert scene.engine.run(descriptor).status == Status.BAD_DESCRIPTOR


def test_invalidate_records():
    scene = Scene()
    for opcode in (4, 5):
        raw = bytearray(64)
        raw[0] = opcode
        raw[4:8] = (3 | 9 << 16).to_bytes(4, "little")
        result = scene.engine.run(bytes(raw), queue=1, ring_index=4)
        print(f"invalidate opcode {opcode}: {result.record}")
        assert result.status == Status.SUCCESS and result.record.tag == 3


def test_record_layout():
    record = Record(tag=0xBEEF, status=5, queue=3, ring_index=0x1234, cycles=99, result_format=2, k_lines=0xABC, v_lines=0x123, masked_rows=1 << 63 | 5)
    raw = record.encode()
    words = np.frombuffer(raw, dtype="<u4")
    print("record words", [hex(word) for word in words])
    assert words[0] == 0x0305BEEF and words[1] == 0x1234 and words[2] == 99
    assert words[3] == 2 | 0xABC << 4 | 0x123 << 16
    assert words[4] == 5 and words[5] == 0x80000000 and words[6] == words[7] == 0
    assert Record.decode(raw) == record
    assert Descriptor.decode(bytes(64)).opcode == 0


def test_restated_result():
    scene, sequence = attention_scene(tokens=40)
    descriptor, _, _ = scene.job(0, sequence, 2, 0, 40, 38)
    result = scene.engine.run(descriptor, queue=2, ring_index=5)
    assert result.status == Status.SUCCESS and result.writes
    print("a result restated as bus error keeps its key and leaves its writes unspecified")
    failed = result.restated(Status.BUS_ERROR)
    assert failed.status == Status.BUS_ERROR and failed.statuses == {Status.BUS_ERROR}
    assert failed.key == result.key and failed.writes == [] and failed.record.masked_rows == 0
    covered = {(access.address, access.end) for access in failed.unspecified}
    assert all((write.address, write.end) in covered for write in result.writes)
    print("the original result is unchanged")
    assert result.status == Status.SUCCESS
    record = Record(tag=result.record.tag, status=Status.BUS_ERROR, queue=2, ring_index=5, masked_rows=3)
    assert compare_job(scene.memory, failed, record) == []
