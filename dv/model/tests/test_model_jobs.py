"""Whole attention jobs against the FP64 reference."""

from dataclasses import dataclass

import numpy as np
import pytest
from model_setup import Scene, f32_word
from ref_fp64 import TARGET_LSE_ERROR, accuracy, attention, bf16_to_f64, e4m3_to_f64, row_errors

from sk_model import PageFormat, Status, arith, compare_job, read_array

# The outputs are BF16, so a row may sit one BF16 unit from the rounded FP64 result
BF16_BOUND = 2.0**-7
# The FP32 result before rounding carries only the engine's own error
FP32_BOUND = 2.0**-14


@dataclass
class Case:
    name: str
    head_dim: int
    group: int
    qtok: int
    page: int
    tokens: int
    start: int
    end: int
    qpos0: int
    new_rows: int = 0
    causal: bool = False
    window: int = 0
    fp8: bool = False
    compressed: tuple = ()


CASES = [
    Case("decode", 128, 8, 1, 16, 301, 0, 301, 300, new_rows=1, causal=True),
    Case("prefill chunk across a page", 64, 2, 16, 32, 106, 20, 106, 90, new_rows=16, causal=True, window=40),
    Case("fp8 with appends across a page", 256, 1, 4, 64, 200, 0, 200, 190, new_rows=4, causal=True, fp8=True),
    Case("compressed pages", 128, 4, 2, 32, 128, 10, 128, 126, new_rows=2, causal=True, compressed=(0, 2)),
    Case("masked rows", 64, 4, 16, 16, 200, 100, 200, 90, causal=True),
    Case("window without causal", 128, 1, 8, 64, 256, 0, 256, 250, window=64),
    Case("empty range", 64, 2, 3, 16, 64, 50, 50, 49),
]


def setup_case(case, seed=1):
    scene = Scene(seed=seed)
    scales = {}
    if case.fp8:
        scales = dict(
            k_scale=f32_word(0.02), v_scale=f32_word(0.03), k_inv_scale=f32_word(1 / 0.02), v_inv_scale=f32_word(1 / 0.03)
        )
    scene.configure(
        0,
        head_dim=case.head_dim,
        group=case.group,
        page=case.page,
        fp8=case.fp8,
        causal=case.causal,
        window=case.window,
        score_scale=f32_word(np.log2(np.e) / np.sqrt(case.head_dim)),
        **scales,
    )
    formats = {block: PageFormat.COMPRESSED for block in case.compressed}
    sequence = scene.sequence(0, case.tokens, formats, scale=1.0)
    descriptor, query, new = scene.job(0, sequence, case.qtok, case.start, case.end, case.qpos0, case.new_rows)
    return scene, sequence, descriptor, query, new


def reference(case, scene, sequence, descriptor, query, new):
    """FP64 attention over the stored tokens, with the appended rows as the pages now hold them."""
    config = scene.state.slots[descriptor.slot]
    keys = sequence.keys.copy()
    values = sequence.values.copy()
    positions = descriptor.qpos0 + np.arange(case.new_rows)
    if case.new_rows:
        if case.fp8:
            keys[positions] = arith.e4m3_quant(new[0], config.k_inv_scale)
            values[positions] = arith.e4m3_quant(new[1], config.v_inv_scale)
        else:
            keys[positions] = new[0]
            values[positions] = new[1]
    if case.fp8:
        k = e4m3_to_f64(keys, arith.from_bits(np.uint32(config.k_scale)))
        v = e4m3_to_f64(values, arith.from_bits(np.uint32(config.v_scale)))
    else:
        k, v = bf16_to_f64(keys), bf16_to_f64(values)
    scale = float(arith.from_bits(np.uint32(config.score_scale))) * np.log(2.0)
    result = attention(
        bf16_to_f64(query), k, v, scale, descriptor.start, descriptor.end, descriptor.qpos0, config.group, case.causal, case.window
    )
    return result, keys, values


@pytest.mark.parametrize("case", CASES, ids=[case.name for case in CASES])
def test_job_against_fp64(case):
    scene, sequence, descriptor, query, new = setup_case(case)
    result = scene.engine.run(descriptor)
    assert result.status == Status.SUCCESS
    ref, keys, values = reference(case, scene, sequence, descriptor, query, new)

    out = bf16_to_f64(result.out)
    lse = result.lse.view(np.float32).astype(np.float64)
    report = accuracy(out, lse, ref)
    print(f"{case.name}: " + "; ".join(report.lines()))

    # Masked rows
    assert (result.masked == ref.masked).all()
    assert result.record.masked_rows == ref.masked_bits
    assert (result.out[result.masked] == 0).all()
    assert (result.lse[result.masked] == 0xFF800000).all()

    # Accuracy of the live rows
    live = ~ref.masked
    if live.any():
        fp32_error = row_errors(result.trace.scaled[live], ref.out[live]).max()
        print(f"{case.name}: FP32 result error 2^{np.log2(max(fp32_error, 2.0**-60)):.2f}")
        assert fp32_error <= FP32_BOUND
        assert report.worst_engine_error <= BF16_BOUND
        assert report.worst_lse_error <= TARGET_LSE_ERROR

    # Memory holds the outputs and the appended rows
    assert compare_job(scene.memory, result) == []
    page = case.page
    for index in range(case.new_rows):
        position = descriptor.qpos0 + index
        entry = sequence.entries[position // page]
        for plane, stored in ((0, keys), (1, values)):
            address = scene.state.plane_address(entry.page, plane) + (position % page) * case.head_dim * stored.itemsize
            row = read_array(scene.memory, address, stored.dtype, (case.head_dim,))
            assert (row == stored[position]).all()


def test_masked_token_data_never_matters():
    case = Case("poisoned", 64, 2, 4, 16, 64, 5, 40, 30, causal=True, window=20)
    scene, sequence, descriptor, query, new = setup_case(case)
    clean = scene.engine.run(descriptor)

    # Put NaN and infinity in every token that no row may use
    query_positions = descriptor.qpos0 + np.arange(case.qtok)
    poison = np.array([0x7FC0, 0x7F80, 0xFF80, 0x7F81], dtype=np.uint16)
    for position in range(case.tokens):
        used = any(
            case.start <= position < case.end and position <= query and position + case.window > query for query in query_positions
        )
        if used:
            continue
        entry = sequence.entries[position // case.page]
        row = np.resize(poison, case.head_dim)
        for plane in (0, 1):
            address = scene.state.plane_address(entry.page, plane) + 2 * (position % case.page) * case.head_dim
            scene.memory.write(address, row.astype("<u2").tobytes())
    poisoned = scene.engine.run(descriptor)
    print("masked tokens hold NaN and infinity patterns")
    assert (poisoned.out == clean.out).all()
    assert (poisoned.lse == clean.lse).all()


def test_nan_in_a_live_token():
    case = Case("nan", 64, 1, 1, 16, 32, 0, 32, 31)
    scene, sequence, descriptor, query, new = setup_case(case)
    entry = sequence.entries[0]
    scene.memory.write(scene.state.plane_address(entry.page, 1) + 2 * 3 * case.head_dim, bytes([0xC0, 0x7F]))
    result = scene.engine.run(descriptor)
    print("a NaN in a live V row gives a NaN in that output column only")
    assert result.out[0, 0] == 0x7FC0
    assert (result.out[0, 1:] != 0x7FC0).all()


def test_first_difference_report():
    case = CASES[0]
    scene, sequence, descriptor, query, new = setup_case(case)
    result = scene.engine.run(descriptor)
    address = descriptor.out_addr + 2 * (3 * case.head_dim + 17)
    value = scene.memory.read(address, 2)
    scene.memory.write(address, bytes([value[0] ^ 1, value[1]]))
    scene.memory.write(descriptor.lse_addr + 4 * 5, b"\x00\x00\x80\x7f")
    lines = compare_job(scene.memory, result)
    print("\n".join(lines))
    assert lines[0].startswith("output at") and "1 of" in lines[0]
    assert lines[1].startswith("  row 3 element 17: ")
    assert lines[2].startswith("lse at") and lines[3].startswith("  row 5: 0x7f800000")

    # Error injection helper: which accesses a range touches
    certain, possible = result.touches(descriptor.q_addr, descriptor.q_addr + 64)
    assert [access.kind for access in certain] == ["query"] and possible == []
