"""pytest setup for the top-level tests."""

import os
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]

# Put the testbench, the models and the tests on the path of pytest and of the simulator
for folder in ("dv/tests", "dv/model", "dv/tb"):
    path = str(ROOT / folder)
    if path not in sys.path:
        sys.path.insert(0, path)

# Small-build cases that make test keeps, chosen for what the small build changes
SMALL_BUILD_CASES = (
    # MAX_HEAD_DIM=64
    "dv/tests/test_queues.py::test_queues[small-bad_descriptors]",
    "dv/tests/test_copy.py::test_copy[small-compress_validation]",
    # MAX_BURSTS=1
    "dv/tests/test_memory.py::test_memory[small-interleaved_read_data]",
    "dv/tests/test_queue_control.py::test_queue_control[small-abort_with_bursts_in_flight]",
    "dv/tests/test_targets.py::test_targets[small-utilization_target]",
    # BTC_ENTRIES=16
    "dv/tests/test_invalidation.py::test_invalidation[small-invalidations_under_load]",
    "dv/tests/test_invalidation.py::test_invalidation[small-migrations_with_held_translations]",
    "dv/tests/test_feature_cases.py::test_feature_cases[small-block_table_cache_ways_and_entries]",
    "dv/tests/test_block_table_cache.py::test_block_table_cache[small-reinstall_into_a_full_set]",
    # LANES=64
    "dv/tests/test_attention_smoke.py::test_attention_smoke[small-decode_and_masked_rows]",
    "dv/tests/test_decode.py::test_decode[small-decode_groups_dims_pages]",
    "dv/tests/test_formats.py::test_formats[small-compressed_decode]",
    # Resets of one cycle
    "dv/tests/test_registers.py::test_registers[small-one_cycle_reset_after_commit]",
    "dv/tests/test_registers.py::test_registers[small-access_in_first_cycle_after_one_cycle_reset]",
    "dv/tests/test_memory.py::test_memory[small-doorbell_in_first_cycle_after_one_cycle_reset]",
    "dv/tests/test_memory.py::test_memory[small-clock_edge_release_after_one_cycle]",
    # Abort between grant and dispatch
    "dv/tests/test_abort_cases.py::test_abort_cases[small-abort_between_grant_and_dispatch]",
    # Append corners
    "dv/tests/test_append_cases.py::test_append_cases[small-flip_during_row_writes]",
    "dv/tests/test_append_cases.py::test_append_cases[small-abort_while_writer_waits_for_translation]",
    "dv/tests/test_append_cases.py::test_append_cases[small-table_line_error_for_append]",
    "dv/tests/test_append_cases.py::test_append_cases[small-abort_of_a_queued_append]",
    # Weighted round-robin turns
    "dv/tests/test_dispatch_rules.py::test_dispatch_rules[small-turn_kept_after_rejected_head]",
    # Random mix
    "dv/tests/test_mix.py::test_mix[small-seed1]",
    "dv/tests/test_mix.py::test_mix[small-seed2]",
)


def pytest_configure(config):
    config.addinivalue_line("markers", "sim: builds and simulates sk_top with Verilator")
    config.addinivalue_line("markers", "sweep: runs on the parameter sweep builds")


def is_small_build_case(item):
    return item.nodeid.startswith("dv/tests/") and "[small-" in item.nodeid


def pytest_collection_modifyitems(config, items):
    """With SK_SMALL_CASES=ci, run on the small build only the listed cases and the known issues."""
    choice = os.environ.get("SK_SMALL_CASES", "all")
    if choice == "all":
        return
    if choice != "ci":
        raise pytest.UsageError(f"SK_SMALL_CASES={choice}, expected all or ci")

    # Fail on a listed case that its collected file no longer has
    collected = {item.nodeid for item in items}
    files = {nodeid.split("::", 1)[0] for nodeid in collected}
    missing = [case for case in SMALL_BUILD_CASES if case.split("::", 1)[0] in files and case not in collected]
    if missing:
        raise pytest.UsageError("small-build cases listed for CI but not collected: " + ", ".join(missing))

    keep = set(SMALL_BUILD_CASES) | {item.nodeid for item in items if item.get_closest_marker("xfail")}
    dropped = [item for item in items if is_small_build_case(item) and item.nodeid not in keep]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]
        print(f"\nsmall build: {len(SMALL_BUILD_CASES)} cases kept, {len(dropped)} left to make test-small", flush=True)
