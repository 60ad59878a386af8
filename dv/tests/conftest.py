"""pytest setup for the top-level tests."""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Put the testbench, the models and the tests on the path of pytest and of the simulator
for folder in ("dv/tests", "dv/model", "dv/tb"):
    path = str(ROOT / folder)
    if path not in sys.path:
        sys.path.insert(0, path)


def pytest_configure(config):
    config.addinivalue_line("markers", "sim: builds and simulates sk_top with Verilator")
    config.addinivalue_line("markers", "sweep: runs on the parameter sweep builds")
