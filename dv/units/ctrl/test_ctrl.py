"""Register bank and queue manager smoke tests, built with Verilator and run through cocotb."""

import os
import shlex
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
TOPLEVEL = "sk_ctrl_tb"
BUILD_JOBS = 2

# File lists of the build, in compile order
FILE_LISTS = [
    "rtl/common/common.f",
    "rtl/ram/ram.f",
    "rtl/ram/sim/sim.f",
    "rtl/arith/arith.f",
    "rtl/regs/regs.f",
    "rtl/queue/queue.f",
    "rtl/checkers/sk_common_chk.f",
    "rtl/checkers/sk_ctrl_chk.f",
]


def log(message):
    print(f"[ctrl] {message}", flush=True)


def rtl_root():
    root = Path(os.environ.get("SK_RTL_ROOT", REPO / "rtl"))
    return (root if root.is_absolute() else REPO / root).resolve()


def build_root():
    root = Path(os.environ.get("SK_BUILD_DIR", REPO / "build" / "sim"))
    return (root if root.is_absolute() else REPO / root).resolve() / "ctrl"


def resolve(text, folder):
    """Paths under rtl/ follow SK_RTL_ROOT; other relative paths are taken from the list's folder."""
    if text.startswith("rtl/"):
        return rtl_root() / text[len("rtl/") :]
    path = Path(text)
    return path if path.is_absolute() else folder / path


def read_list(path, sources):
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} not found")
    tokens = []
    for line in path.read_text().splitlines():
        tokens.extend(shlex.split(line.split("//", 1)[0]))
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token in ("-f", "-F"):
            read_list(resolve(tokens[index], path.parent), sources)
            index += 1
        elif token.startswith("+incdir+"):
            continue
        else:
            source = resolve(token, path.parent)
            if not source.is_file():
                raise FileNotFoundError(f"{path}: {token} not found")
            if source not in sources:
                sources.append(source)


def collect_sources():
    root = rtl_root()
    sources = [root / "sk_pkg.sv"] + sorted((root / "if").glob("*.sv"))
    for name in FILE_LISTS:
        read_list(resolve(name, REPO), sources)
    sources.append(HERE / "sk_ctrl_tb.sv")
    return sources


@pytest.fixture(scope="module")
def build_dir():
    import cocotb_tools.runner as cocotb_runner

    folder = build_root()
    sources = collect_sources()
    log(f"building {TOPLEVEL} from {len(sources)} sources in {folder}")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=[resolve("scripts/lint_waivers.vlt", REPO), HERE / "ctrl_tb.vlt"] + sources,
        hdl_toplevel=TOPLEVEL,
        build_dir=folder,
        build_args=["-Wall", "--assert", "--x-assign", "unique", "--x-initial", "unique", "--verilate-jobs", str(BUILD_JOBS)],
        timescale=("1ns", "1ps"),
        log_file=folder / "build.log",
    )
    log("build done")
    return folder


def run(build_dir, module, seed=1):
    from cocotb_tools.check_results import get_results
    import cocotb_tools.runner as cocotb_runner

    test_dir = build_dir / "runs" / module
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    log(f"running {module} seed {seed}")
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
            extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
            results_xml=str(results),
            timescale=("1ns", "1ps"),
        )
    except SystemExit as error:
        log(f"{module}: simulator exit {error.code}")
    tests, failed = get_results(results)
    log(f"{module}: {tests - failed} of {tests} passed")
    assert tests > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {failed} of {tests} failed, see {test_dir}"


def test_regs(build_dir):
    run(build_dir, "regs_smoke")


def test_queue_mgr(build_dir):
    run(build_dir, "queue_smoke")


def test_record(build_dir):
    run(build_dir, "record_smoke")


def test_reset(build_dir):
    run(build_dir, "reset_smoke")
