"""Rings, dispatch order, abort, drain, hazards and translations."""

import numpy as np
from model_setup import Scene

from sk_model import (
    BlockEntry,
    Engine,
    InvalidateDescriptor,
    Opcode,
    QueueModel,
    Record,
    Ring,
    Status,
    compare_expectation,
    compare_memories,
    read_array,
    read_records,
    snapshot,
)

RING_BASE = 0x2000_0000


def queue_scene(rings=2, size_log2=4, weights=(1, 1, 1, 1)):
    scene = Scene(seed=4)
    scene.configure(0, head_dim=64, group=2, page=16)
    model = QueueModel(scene.memory, engine=scene.engine)
    for queue in range(rings):
        model.setup_ring(queue, RING_BASE + 0x10000 * queue, size_log2, weights[queue])
    return scene, model


def invalidate(tag, sequence=None):
    if sequence is None:
        return InvalidateDescriptor(opcode=Opcode.INVALIDATE_ALL, tag=tag)
    return InvalidateDescriptor(opcode=Opcode.INVALIDATE_SEQUENCE, tag=tag, sequence=sequence)


def test_weighted_round_robin():
    scene, model = queue_scene(weights=(2, 1, 1, 1))
    for queue in (0, 1):
        for index in range(4):
            model.place(queue, invalidate(10 * queue + index))
    model.run()
    order = [queue for queue, _, _ in model.order]
    print(f"dispatch order with weights 2 and 1: {order}")
    assert order == [0, 0, 1, 0, 0, 1, 1, 1]
    assert model.totals() == (8, 0)


def test_ring_wraps():
    scene, model = queue_scene(rings=1, size_log2=1)
    indices = []
    for tag in range(5):
        indices.append(model.place(0, invalidate(tag)))
        model.run()
    print(f"two-entry ring indices {indices}")
    assert indices == [0, 1, 0, 1, 0]
    assert sorted(key[1] for key in model.expectations) == [0, 0, 0, 1, 1]

    # Announce by doorbell a descriptor written by hand
    scene.memory.write(RING_BASE + 64, invalidate(9).encode())
    model.doorbell(0, 2)
    assert model.run()[0].record == Record(tag=9, queue=0, ring_index=1)
    assert scene.engine.run_ring_entry(RING_BASE, 1, 0, 3).record == Record(tag=9, queue=0, ring_index=3)


def test_pause_and_drain():
    scene, model = queue_scene()
    model.pause(0)
    model.place(0, invalidate(1))
    model.place(1, invalidate(2))
    model.run()
    print("paused ring 0 keeps its descriptor")
    assert [key[2] for key in model.order] == [2]

    model.place(0, invalidate(3))
    model.drain(0)
    model.place(0, invalidate(4))
    model.run()
    print("a drain of a paused ring waits for PAUSE to clear")
    assert model.draining(0) and [key[2] for key in model.order] == [2]
    model.pause(0, False)
    model.run()
    print("drain completes what was announced, then pauses the ring")
    assert [key[2] for key in model.order] == [2, 1, 3]
    assert model.rings[0].paused and not model.draining(0)
    assert model.irq_status() == 0x1 | 0x10
    model.pause(0, False)
    model.run()
    assert [key[2] for key in model.order] == [2, 1, 3, 4]


def test_abort():
    scene, model = queue_scene()
    for tag in (1, 2, 3):
        model.place(0, invalidate(tag))
    model.run(limit=1)
    model.abort(0)
    model.place(0, invalidate(4))
    model.run()
    expected = {key[2]: sorted(model.expectations[key].statuses) for key in model.expectations}
    print(f"statuses after abort: {expected}")
    assert expected == {1: [Status.SUCCESS, Status.ABORTED], 2: [Status.ABORTED], 3: [Status.ABORTED], 4: [Status.SUCCESS]}

    # The first may complete either way, the others only aborted
    assert model.observe(Record(tag=1, status=Status.ABORTED, queue=0, ring_index=0)) == []
    assert model.observe(Record(tag=2, status=Status.SUCCESS, queue=0, ring_index=1)) != []
    assert model.observe(Record(tag=2, status=Status.SUCCESS, queue=0, ring_index=1))[0].endswith("completed twice")
    assert model.observe(Record(tag=9, status=Status.SUCCESS, queue=0, ring_index=2))[0].startswith("unexpected")
    assert [expectation.tag for expectation in model.missing()] == [3, 4]
    assert model.error_candidates() == {(Status.ABORTED, 0, 1), (Status.ABORTED, 0, 2), (Status.ABORTED, 0, 3)}


def test_stale_slot_after_commit():
    scene, model = queue_scene()
    sequence = scene.sequence(0, 32)
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 32, 31)
    model.place(0, descriptor)
    model.commit(0, scene.state.slots[0])
    result = model.run()[0]
    print(f"commit under a queued job: {result.record}")
    assert result.status == Status.STALE_SLOT
    assert scene.state.slots[0].generation == descriptor.generation + 1


def test_same_sequence_sees_appends():
    scene, model = queue_scene()
    sequence = scene.sequence(0, 48, capacity=64)
    first, _, new = scene.job(0, sequence, 1, 0, 41, 40, new_rows=1)
    second, _, _ = scene.job(0, sequence, 1, 0, 42, 41, new_rows=1)
    before = snapshot(scene.memory)
    model.place(0, first)
    model.place(0, second)
    results = model.run()
    assert [result.status for result in results] == [Status.SUCCESS, Status.SUCCESS]
    entry = sequence.entries[2]
    row = read_array(scene.memory, scene.state.plane_address(entry.page, 0) + 2 * 8 * 64, "<u2", (64,))
    assert (row == new[0, 0]).all()

    # Without the first job, token 40 holds other data
    alone = Engine(before, scene.state)
    print("the second job reads the row the first appended")
    assert not (alone.run(second).out == results[1].out).all()


def test_translations_held_until_invalidation():
    scene, model = queue_scene()
    sequence = scene.sequence(0, 64)
    descriptor, _, _ = scene.job(0, sequence, 1, 0, 16, 15, seq_id=5)
    model.place(0, descriptor)
    model.run()

    # Rewrite a line mate without invalidating
    moved = BlockEntry(valid=True, page=99)
    old = sequence.entries[2]
    scene.set_entry(sequence, 2, moved)
    later, _, _ = scene.job(0, sequence, 1, 0, 48, 47, seq_id=5)
    choices = scene.engine.translation_choices(later, range(3))
    print(f"block 2 may still use frame {old.page} or {moved.page}")
    assert choices == {2: sorted([old.encode(), moved.encode()])}
    held = snapshot(scene.memory)
    with_old = Engine(held, scene.state).run(later, translations={2: old})
    with_new = Engine(snapshot(scene.memory), scene.state).run(later)
    assert with_old.status == with_new.status == Status.SUCCESS
    assert not (with_old.out == with_new.out).all()

    # Another sequence's invalidation leaves it, its own clears it
    model.place(0, invalidate(20, sequence=6))
    model.run()
    assert scene.engine.translation_choices(later, range(3)) != {}
    model.place(0, invalidate(21, sequence=5))
    model.run()
    assert scene.engine.translation_choices(later, range(3)) == {}
    model.place(0, descriptor)
    model.run()
    model.place(0, invalidate(22))
    model.run()
    assert scene.engine.translations.cached == {}


def test_records_from_the_completion_ring():
    scene, model = queue_scene()
    base = 0x3000_0000
    records = [Record(tag=tag, status=tag % 3, queue=1, ring_index=tag) for tag in range(6)]
    for index, record in enumerate(records):
        scene.memory.write(base + 32 * ((14 + index) % 16), record.encode())
    print("six records that wrap a 16-entry completion ring")
    assert read_records(scene.memory, base, 4, 14, 6) == records


def test_unreadable_descriptor():
    scene, model = queue_scene()
    model.place(0, invalidate(7))
    result = model.unreadable(0, 0)
    print(f"descriptor read error: {result.record}")
    assert result.record.tag == 0 and result.status == Status.BUS_ERROR
    assert model.rings[0].head == 1


def test_memory_comparison_report():
    scene, model = queue_scene()
    other = snapshot(scene.memory)
    other.write(0x1234, b"\x55")
    lines = compare_memories(other, scene.memory)
    print("\n".join(lines))
    assert lines[0] == "1 bytes differ from the model" and "0x1234" in lines[1]
    assert compare_memories(other, scene.memory, ignore=[(0x1000, 0x2000)]) == []
    assert np.array_equal(np.frombuffer(scene.memory.read(0x1234, 1), np.uint8), [0])


def test_scoreboard_flow():
    """A second model plays the block: records land shuffled in the completion ring."""
    scene, model = queue_scene(weights=(1, 3, 1, 1))
    sequence = scene.sequence(0, 80, capacity=96)
    jobs = [scene.job(0, sequence, 2, 0, 80 + step, 79 + step, new_rows=1)[0] for step in range(3)]
    for job in jobs:
        model.place(1, job)
    model.place(0, invalidate(40, sequence=1))
    model.place(0, jobs[0])
    before = snapshot(scene.memory)
    expected = model.run()

    # Play the block on its own copy and write its records in another order
    block = QueueModel(before, state=scene.state)
    for queue in (0, 1):
        block.rings[queue] = Ring(**vars(model.rings[queue]))
        block.rings[queue].head = 0
    played = block.run()
    cring = 0x3000_0000
    for slot, index in enumerate([4, 2, 0, 3, 1]):
        record = played[index].record
        record.cycles = 1000 + slot
        before.write(cring + 32 * slot, record.encode())

    # Check records, data and stray writes
    problems = []
    for record in read_records(before, cring, 4, 0, len(played)):
        problems += model.observe(record)
        problems += compare_expectation(before, model.expectations[record.key], record)
    problems += compare_memories(before, scene.memory, ignore=[(cring, cring + 32 * 16)])
    print(f"{len(expected)} jobs checked, {len(problems)} problems")
    assert problems == [] and model.missing() == []
