"""Lost records, error registers and abort status."""

import pytest
from model_setup import Scene

from sk_model import BlockEntry, CopyDescriptor, Opcode, QueueModel, Record, RegisterFile, Status, err_info

IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
ERR_INFO = 0x028
ERR_TAG = 0x02C
ERR_SLOT = 0x030
CRING_SIZE = 0x208
CRING_TAIL = 0x210
JOBS_DONE = 0x310
JOBS_FAILED = 0x314
RECORDS_LOST = 0x328
COUNTER_CLEAR = 0x33C
RING_BASE = 0x2000_0000


def registers_of(file):
    names = ("IRQ_STATUS", "ERR_INFO", "ERR_TAG", "ERR_SLOT", "CRING_TAIL", "JOBS_DONE", "JOBS_FAILED", "RECORDS_LOST")
    offsets = (IRQ_STATUS, ERR_INFO, ERR_TAG, ERR_SLOT, CRING_TAIL, JOBS_DONE, JOBS_FAILED, RECORDS_LOST)
    return {name: file.read(offset)[0] for name, offset in zip(names, offsets)}


def test_err_info_fields():
    print("ERR_INFO holds status, queue and the own status of a lost record")
    assert err_info(Status.BAD_DESCRIPTOR, 2) == 0x203
    assert err_info(Status.RECORD_LOST, 3, Status.BUS_ERROR) == 0x070308
    assert err_info(Status.RECORD_LOST, 1, Status.SUCCESS) == 0x108
    file = RegisterFile()
    file.values[ERR_INFO] = 0xFFFFFFFF
    assert file.read(ERR_INFO)[0] == 0x00FF03FF
    assert not file.write(ERR_INFO, 0)
    assert file.read(ERR_INFO)[0] == 0x00FF03FF


def test_lost_records_in_ring_order():
    file = RegisterFile()
    file.write(CRING_SIZE, 2)
    file.write(IRQ_ENABLE, 0x3)
    steps = [
        ("success", Record(tag=10, status=Status.SUCCESS, queue=0, ring_index=0), False),
        ("lost success", Record(tag=11, status=Status.SUCCESS, queue=1, ring_index=7), True),
        ("success after a lost record", Record(tag=12, status=Status.SUCCESS, queue=2, ring_index=0), False),
        ("bad descriptor", Record(tag=13, status=Status.BAD_DESCRIPTOR, queue=3, ring_index=9), False),
        ("lost bad descriptor", Record(tag=14, status=Status.BAD_DESCRIPTOR, queue=2, ring_index=1), True),
        ("lost bus error", Record(tag=15, status=Status.BUS_ERROR, queue=0, ring_index=0xFFFF), True),
        ("aborted after lost records", Record(tag=16, status=Status.ABORTED, queue=1, ring_index=1), False),
    ]
    expected = [
        (0x1, 0, 0, 0, 1, 1, 0, 0),
        (0x3, 0x108, 0x7000B, 1, 2, 2, 1, 1),
        (0x3, 0x108, 0x7000B, 1, 3, 3, 1, 1),
        (0x3, 0x303, 0x9000D, 1, 0, 4, 2, 1),
        (0x3, 0x030208, 0x1000E, 0, 1, 5, 3, 2),
        (0x3, 0x070008, 0xFFFF000F, 1, 2, 6, 4, 3),
        (0x3, 0x101, 0x10010, 1, 3, 7, 5, 3),
    ]
    for (label, record, lost), (irq_status, info, tag, slot, tail, done, failed, records_lost) in zip(steps, expected):
        file.record_written(record, lost)
        values = registers_of(file)
        print(f"{label}: {values}")
        assert values == {
            "IRQ_STATUS": irq_status,
            "ERR_INFO": info,
            "ERR_TAG": tag,
            "ERR_SLOT": slot,
            "CRING_TAIL": tail,
            "JOBS_DONE": done,
            "JOBS_FAILED": failed,
            "RECORDS_LOST": records_lost,
        }
        assert file.irq

        # Clear COMPLETION between steps so that ERROR shows alone
        file.write(IRQ_STATUS, 0x1)
        assert file.read(IRQ_STATUS)[0] == irq_status & 0x2


def test_lost_record_raises_error_alone():
    file = RegisterFile()
    file.write(IRQ_ENABLE, 0x2)
    file.record_written(Record(tag=3, status=Status.SUCCESS, queue=1, ring_index=5))
    print("a success raises COMPLETION, which is masked")
    assert file.read(IRQ_STATUS)[0] == 0x1 and not file.irq
    file.record_written(Record(tag=4, status=Status.SUCCESS, queue=1, ring_index=6), lost=True)
    print("its lost neighbour raises ERROR")
    assert file.read(IRQ_STATUS)[0] == 0x3 and file.irq
    assert (file.read(ERR_INFO)[0], file.read(ERR_TAG)[0], file.read(ERR_SLOT)[0]) == (0x108, 0x60004, 1)
    assert file.read(RECORDS_LOST)[0] == 1
    file.write(COUNTER_CLEAR, 1)
    assert (file.read(JOBS_DONE)[0], file.read(JOBS_FAILED)[0], file.read(RECORDS_LOST)[0]) == (0, 0, 0)
    print("COUNTER_CLEAR leaves the tail, ERR_INFO, ERR_TAG and ERR_SLOT")
    assert file.read(CRING_TAIL)[0] == 2 and file.read(ERR_SLOT)[0] == 1 and file.read(ERR_INFO)[0] == 0x108


def test_completion_tail_wraps():
    file = RegisterFile()
    file.write(CRING_SIZE, 1)
    for number in range(5):
        file.record_written(Record(tag=number, queue=0, ring_index=number), lost=number == 3)
    print("a two-entry completion ring wraps its tail and names the lost slot")
    assert file.read(CRING_TAIL)[0] == 1 and file.read(ERR_SLOT)[0] == 1
    assert (file.read(JOBS_DONE)[0], file.read(JOBS_FAILED)[0], file.read(RECORDS_LOST)[0]) == (5, 1, 1)


def test_queue_model_counts_lost_records_once():
    scene = Scene(seed=5)
    model = QueueModel(scene.memory, engine=scene.engine)
    model.setup_ring(1, RING_BASE)
    bad = bytearray(64)
    bad[0] = 0x33
    bad[4] = 21
    model.place(1, CopyDescriptor(opcode=Opcode.COPY, tag=20, src_page=1, dst_page=2))
    model.place(1, bytes(bad))
    model.place(1, CopyDescriptor(opcode=Opcode.COPY, tag=22, src_page=3, dst_page=4))
    model.run()
    records = [expectation.result_for(min(expectation.statuses)).record for expectation in model.expectations.values()]
    assert [record.status for record in records] == [Status.SUCCESS, Status.BAD_DESCRIPTOR, Status.SUCCESS]
    print("without lost records the bad descriptor alone counts as failed")
    assert model.irq_status() == 0x3 and model.totals() == (3, 1)

    # Lose the bad descriptor's record and a success
    assert model.observe(records[0]) == []
    assert model.observe(records[1], lost=True) == []
    assert model.observe(records[2], lost=True) == []
    print(f"lost records: {sorted(model.lost)}")
    assert model.totals() == (3, 2)
    assert model.irq_status() == 0x3
    assert model.error_candidates() == {(Status.RECORD_LOST, 1, 21), (Status.RECORD_LOST, 1, 22)}


def test_lost_success_alone_raises_error():
    scene = Scene(seed=6)
    model = QueueModel(scene.memory, engine=scene.engine)
    model.setup_ring(0, RING_BASE)
    model.place(0, CopyDescriptor(opcode=Opcode.COPY, tag=30, src_page=1, dst_page=2))
    result = model.run()[0]
    assert model.irq_status() == 0x1
    model.observe(result.record, lost=True)
    print("one lost success sets ERROR and counts as failed")
    assert model.irq_status() == 0x3 and model.totals() == (1, 1)


@pytest.mark.parametrize("since_response", [None, 0, 15, 16, 400])
def test_abort_status_of_attention_job(since_response):
    scene = Scene(seed=7)
    scene.configure(0, head_dim=64, group=2, page=16)
    sequence = scene.sequence(0, 40)
    descriptor, _, _ = scene.job(0, sequence, 2, 0, 40, 38)
    result = scene.engine.run(descriptor, queue=2, ring_index=4)
    assert result.status == Status.SUCCESS
    outcome = scene.engine.after_abort(result, since_response)
    print(f"abort {since_response} cycles after the last write response: statuses {sorted(outcome.statuses)}")
    if since_response is None:
        assert outcome.status == Status.ABORTED and outcome.statuses == {Status.ABORTED}
        assert outcome.writes == [] and {access.kind for access in outcome.unspecified} >= {"output", "lse"}
        assert outcome.record.key == result.record.key and outcome.record.masked_rows == 0
    elif since_response < 16:
        assert outcome.status == Status.SUCCESS and outcome.statuses == {Status.SUCCESS, Status.ABORTED}
        assert outcome.writes == result.writes
        assert outcome.check_record(Record(tag=result.record.tag, status=Status.ABORTED, queue=2, ring_index=4)) == []
    else:
        assert outcome is result


def test_abort_status_of_other_commands():
    scene = Scene(seed=8)
    scene.configure(0, head_dim=64, group=2, page=16)
    sequence = scene.sequence(0, 40)
    copy = scene.engine.run(CopyDescriptor(opcode=Opcode.COPY, tag=5, src_page=1, dst_page=9, k_lines=2, v_lines=2))
    print("a copy keeps its status")
    assert scene.engine.after_abort(copy) is copy
    stale, _, _ = scene.job(0, sequence, 1, 0, 40, 39, generation=99)
    rejected = scene.engine.run(stale)
    print("a descriptor rejected at dispatch keeps its status")
    assert rejected.status == Status.STALE_SLOT and scene.engine.after_abort(rejected) is rejected
    scene.set_entry(sequence, 1, BlockEntry(valid=False, page=3))
    broken, _, _ = scene.job(0, sequence, 1, 0, 40, 39)
    failed = scene.engine.run(broken)
    outcome = scene.engine.after_abort(failed)
    print("a job that fails on its own may complete with either status")
    assert failed.status == Status.INVALID_TRANSLATION
    assert outcome.statuses == {Status.ABORTED, Status.INVALID_TRANSLATION}
