"""Gate-level simulation of the synthesized sk_top in Icarus."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

GLS_DIR = Path(__file__).resolve().parent
REPO_ROOT = GLS_DIR.parents[1]
sys.path.insert(0, str(REPO_ROOT / "dv" / "tb"))

from sk_tb.runner import SHIPPED_BUILDS, TB_DIRS, failure_messages  # noqa: E402

CELL_FILES = (
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
)
CONTROL_OUTPUTS = (
    "axi_r0_arvalid",
    "axi_r0_rready",
    "axi_r1_arvalid",
    "axi_r1_rready",
    "axi_w_awvalid",
    "axi_w_wvalid",
    "axi_w_bready",
    "apb_pready",
    "apb_pslverr",
    "irq",
)
MACRO_MODELS = GLS_DIR / "sk_gls_macros.v"
FLOP_MODELS = GLS_DIR / "sk_gls_flops.v"
RESET_BENCH = GLS_DIR / "sk_gls_reset_tb.v"
CLOCK_PERIOD_PS = 2778
TIMESCALE = ("1ns", "1ps")


class GlsError(RuntimeError):
    pass


def log(message):
    print(f"gls: {message}", flush=True)


def platform_dir():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise GlsError("FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
    return Path(flow_home) / "platforms" / "asap7"


def cell_models():
    """The ASAP7 cell models where the flow keeps them."""
    folder = platform_dir() / "verilog" / "stdcell"
    paths = [folder / name for name in CELL_FILES]
    missing = [str(path) for path in paths if not path.is_file()]
    if missing:
        raise GlsError(f"cell models missing: {', '.join(missing)}")
    return paths


def random_flop_models(out):
    """The cell models with the plain flops swapped for the random-start models of FLOP_MODELS."""
    replaced = set(re.findall(r"^module\s+(\w+)", FLOP_MODELS.read_text(), re.MULTILINE))
    cell = re.compile(r"^`celldefine\s*\nmodule\s+(\w+)\b.*?^endmodule\s*\n`endcelldefine\s*\n", re.S | re.M)
    removed = set()

    def keep(found):
        if found.group(1) in replaced:
            removed.add(found.group(1))
            return ""
        return found.group(0)

    # Write a copy of every cell file that loses a flop
    paths = []
    for path in cell_models():
        text = path.read_text()
        kept = cell.sub(keep, text)
        if kept != text:
            path = out / path.name
            path.write_text(kept)
        paths.append(path)
    if removed != replaced:
        raise GlsError(f"no platform model to replace for {', '.join(sorted(replaced - removed))}")
    log(f"flops start at random values, with {FLOP_MODELS.name} for {', '.join(sorted(replaced))}")
    return [*paths, FLOP_MODELS]


def check_netlist(netlist):
    """Fail on a missing netlist or on a macro without a model."""
    if not netlist.is_file():
        raise GlsError(f"netlist {netlist} not found, run make synth first")
    modeled = set(re.findall(r"^module\s+(fake\w+)", MACRO_MODELS.read_text(), re.MULTILINE))
    used = set()
    with open(netlist) as handle:
        for line in handle:
            found = re.match(r"\s*(fake\w+)\s", line)
            if found:
                used.add(found.group(1))
    unmodeled = sorted(used - modeled)
    if unmodeled:
        raise GlsError(f"no model for the macros {', '.join(unmodeled)}")
    log(f"netlist {netlist}, macros {', '.join(sorted(used))}")


class MemoryWatch:
    """Peak resident memory of the simulator processes under this one, with a limit that ends them."""

    def __init__(self, limit_bytes, names=("vvp", "iverilog", "ivl")):
        self.limit = limit_bytes
        self.names = names
        self.peak = 0
        self.exceeded = None
        self.stopped = threading.Event()
        self._thread = threading.Thread(target=self._run, daemon=True)

    def __enter__(self):
        self._thread.start()
        return self

    def __exit__(self, *exc):
        self.stopped.set()
        self._thread.join()

    def _children(self):
        parents = {}
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
                parents[int(entry.name)] = int(fields[1])
            except (OSError, IndexError, ValueError):
                continue
        found, frontier = [], [os.getpid()]
        while frontier:
            parent = frontier.pop()
            for pid, ppid in parents.items():
                if ppid == parent:
                    found.append(pid)
                    frontier.append(pid)
        return found

    def _run(self):
        while not self.stopped.wait(2):
            total = 0
            watched = []
            for pid in self._children():
                try:
                    name = (Path("/proc") / str(pid) / "comm").read_text().strip()
                    if name not in self.names:
                        continue
                    status = (Path("/proc") / str(pid) / "status").read_text()
                except OSError:
                    continue
                found = re.search(r"VmRSS:\s+(\d+) kB", status)
                if found:
                    total += int(found.group(1)) * 1024
                    watched.append(pid)
            self.peak = max(self.peak, total)
            if total > self.limit and self.exceeded is None:
                self.exceeded = total
                print(f"gls: simulator at {total / 2**30:.1f} GB, above the limit of {self.limit / 2**30:.1f} GB, ending it", flush=True)
                for pid in watched:
                    try:
                        os.kill(pid, 9)
                    except OSError:
                        pass


def run_logged(command, log_path, watch_limit, prefix="gls", names=("vvp", "iverilog", "ivl")):
    """Run a tool with its output in a log and on the console; return its exit code, seconds and peak memory."""
    started = time.monotonic()
    first_line = None
    with MemoryWatch(watch_limit, names) as watch, open(log_path, "w") as log_file:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            first_line = first_line or time.monotonic()
            log_file.write(line)
            log_file.flush()
            if line.startswith(prefix) or "error" in line.lower():
                print(line, end="", flush=True)
        code = process.wait()
    if watch.exceeded:
        raise GlsError(f"{command[0]} went above the memory limit ({watch.exceeded / 2**30:.1f} GB), see {log_path}")
    run_logged.after_first_line = time.monotonic() - (first_line or started)
    return code, time.monotonic() - started, watch.peak


def control_cone(netlist, out, limit):
    """Cut the netlist down to the sequential fan-in of the control outputs and PRDATA.

    The cone keeps every cell and macro that can reach those outputs in any number of
    cycles, unchanged, so their values in simulation are those of the whole netlist.
    """
    cone = out / "cone.v"

    # Reuse a cone cut from the same netlist with the same tools
    sources = [netlist, GLS_DIR / "cone.py", MACRO_MODELS, Path(__file__)]
    if cone.is_file() and all(cone.stat().st_mtime > path.stat().st_mtime for path in sources):
        log(f"reusing the cone in {cone}")
        return cone
    command = [sys.executable, str(GLS_DIR / "cone.py"), str(netlist), "--models", *[str(path) for path in cell_models()]]
    command += [str(MACRO_MODELS), "--outputs", *CONTROL_OUTPUTS, "apb_prdata", "--out", str(cone), "--report", str(out / "cone_report.txt")]
    log("cutting the cone of the control outputs and PRDATA out of the netlist")
    code, seconds, peak = run_logged(command, out / "cone.log", limit, names=("python3", "python"))
    if code or not cone.is_file():
        raise GlsError(f"the cone could not be cut (exit code {code}), see {out / 'cone.log'}")
    log(f"cone written in {seconds:.0f} s, peak memory {peak / 2**30:.2f} GB")
    return cone


def compile_reset_bench(netlist, out, limit):
    vvp = out / "reset.vvp"
    command = ["iverilog", "-g2012", "-o", str(vvp), "-s", "sk_gls_reset_tb", str(RESET_BENCH), str(netlist), str(MACRO_MODELS)]
    command += [str(path) for path in cell_models()]
    log(f"compiling the reset bench on the netlist: {' '.join(command)}")
    code, seconds, peak = run_logged(command, out / "reset_compile.log", limit, prefix="gls")
    if code:
        raise GlsError(f"iverilog failed with exit code {code}, see {out / 'reset_compile.log'}")
    log(f"compiled in {seconds:.0f} s, peak memory {peak / 2**30:.2f} GB")
    compile_reset_bench.peak = peak
    return vvp


def run_reset(vvp, out, config, reset_cycles, check_cycles, limit):
    """Start every flop at X, hold rst_n low, release it and check the control outputs."""
    plusargs = [f"+reset_cycles={reset_cycles}", f"+check_cycles={check_cycles}"]
    plusargs += [f"+sk_{key.lower()}={value}" for key, value in config.parameters.items()]
    # Flush every line, so that the time of the first line marks the end of elaboration
    command = ["stdbuf", "-oL", "vvp", "-n", str(vvp), *plusargs]
    log(f"running the reset bench: {' '.join(command)}")
    code, seconds, peak = run_logged(command, out / f"reset_{reset_cycles}.log", limit, prefix="gls-reset")
    text = (out / f"reset_{reset_cycles}.log").read_text(errors="replace")
    cycles = reset_cycles + check_cycles
    running = max(run_logged.after_first_line, 1e-3)
    log(
        f"reset bench ran {cycles} cycles in {seconds:.0f} s, {seconds - running:.0f} s of them elaboration "
        f"({cycles / running:.1f} cycles/s), peak memory {peak / 2**30:.2f} GB"
    )
    if code or "gls-reset: PASS" not in text:
        raise GlsError(f"reset check with rst_n low for {reset_cycles} cycles failed (exit code {code}), see {out / f'reset_{reset_cycles}.log'}")
    return peak


def run_test(netlist, out, config, test_module, testcase, seed, timeout, limit, ram_random=False, flop_random=False):
    """Run one top-level cocotb case on the netlist in Icarus; the expected values come from the reference model."""
    import cocotb_tools.runner as cocotb_runner
    from cocotb_tools.check_results import get_results

    for folder in TB_DIRS:
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    memory_file = out / "test_memory.txt"

    class TimedIcarus(cocotb_runner.Icarus):
        def _get_sim_cmd_prefix(self):
            return ["timeout", "--kill-after=30", str(timeout), "/usr/bin/time", "-f", "%M", "-o", str(memory_file)]

    runner = TimedIcarus()
    sources = [netlist, MACRO_MODELS, *(random_flop_models(out) if flop_random else cell_models())]
    build_dir = out / "icarus"
    log(f"compiling sk_top from {netlist} for cocotb into {build_dir}")
    started = time.monotonic()
    with MemoryWatch(limit) as watch:
        try:
            runner.build(
                sources=[str(path) for path in sources],
                hdl_toplevel="sk_top",
                build_dir=build_dir,
                timescale=TIMESCALE,
                always=True,
                log_file=out / "test_compile.log",
            )
        except (RuntimeError, SystemExit) as error:
            if watch.exceeded:
                raise GlsError(
                    f"iverilog went above the memory limit after {time.monotonic() - started:.0f} s, so {test_module}.{testcase} did not run"
                ) from None
            raise GlsError(f"iverilog failed: {error}, see {out / 'test_compile.log'}") from None
    log(f"compiled in {time.monotonic() - started:.0f} s, peak memory {watch.peak / 2**30:.2f} GB")
    compile_peak = watch.peak

    test_dir = out / f"{test_module}.{testcase}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    sim_log = test_dir / "sim.log"
    plusargs = [f"+sk_seed={seed}", "+sk_x_start=1", *config.plusargs(), *(["+sk_ram_random"] if ram_random else [])]
    log(f"running {test_module}.{testcase} on the netlist, seed {seed}, log in {sim_log}")
    started = time.monotonic()
    status = 0
    with MemoryWatch(limit) as watch:
        progress = threading.Thread(target=_follow, args=(sim_log, watch), daemon=True)
        progress.start()
        try:
            runner.test(
                test_module=test_module,
                hdl_toplevel="sk_top",
                hdl_toplevel_lang="verilog",
                testcase=testcase,
                seed=seed,
                plusargs=plusargs,
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(results),
                timescale=TIMESCALE,
                log_file=sim_log,
            )
        except SystemExit as error:
            status = error.code if isinstance(error.code, int) else 1
        except RuntimeError:
            status = 1
    seconds = time.monotonic() - started
    if watch.exceeded:
        raise GlsError(f"vvp went above the memory limit, see {sim_log}")
    peak = max(compile_peak, watch.peak, _time_peak(memory_file))
    cycles = _sim_cycles(sim_log)
    rate = f", {cycles / seconds:.1f} cycles/s" if cycles else ""
    log(f"{test_module}.{testcase} ran {cycles} cycles in {seconds:.0f} s{rate}, peak memory {peak / 2**30:.2f} GB")
    try:
        tests, failed = get_results(results)
    except RuntimeError as error:
        raise GlsError(f"simulator exit code {status} (124 is the {timeout} s time-out), {error}, see {sim_log}") from None
    if tests == 0 or failed:
        reasons = "; ".join(failure_messages(results)) if failed else "no test ran"
        raise GlsError(f"{test_module}.{testcase} failed on the netlist: {reasons}, see {sim_log}")
    if status:
        raise GlsError(f"simulator exit code {status}, see {sim_log}")
    log(f"{test_module}.{testcase} passed on the netlist")
    return peak


def _follow(path, watch):
    """Echo the testbench's own progress lines while the simulation runs."""
    while not path.exists():
        if watch.stopped.wait(1):
            return
    with open(path, errors="replace") as handle:
        while True:
            line = handle.readline()
            if not line:
                if watch.stopped.wait(1):
                    return
                continue
            if re.search(r"sk_tb\.|FIGURE|Error|FAIL|PASS", line):
                print(f"gls: | {line.rstrip()[:200]}", flush=True)


def _time_peak(path):
    try:
        return int(path.read_text().split()[-1]) * 1024
    except (OSError, IndexError, ValueError):
        return 0


def _sim_cycles(sim_log):
    """Cycles simulated, from cocotb's closing summary."""
    try:
        text = sim_log.read_text(errors="replace")
    except OSError:
        return 0
    found = re.findall(r"\*\* TESTS=\d+ .*?\s([\d.]+)\s+[\d.]+\s+[\d.]+\s+\*\*", text)
    return int(float(found[-1]) * 1000 / CLOCK_PERIOD_PS) if found else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--build", default="small", choices=sorted(SHIPPED_BUILDS), help="build the netlist was synthesized at")
    parser.add_argument("--out", default=REPO_ROOT / "build" / "gls", type=Path)
    parser.add_argument("--steps", default="reset test", help="reset, test or both")
    parser.add_argument("--reset-cycles", default="1,16", help="reset lengths to check, comma separated")
    parser.add_argument("--check-cycles", default=200, type=int)
    parser.add_argument("--case", default="test_registers.access_in_first_cycle_after_reset", help="top-level case as module.test")
    parser.add_argument("--case-netlist", default="cone", choices=("cone", "full"), help="the cone of the reset step or the whole netlist")
    parser.add_argument("--seed", default=1, type=int)
    parser.add_argument("--timeout", default=5400, type=int, help="seconds of the top-level case")
    parser.add_argument("--memory-limit", default=6.0, type=float, help="GB a simulator may use")
    parser.add_argument("--ram-random", action="store_true", help="start the case with random RAM words instead of X")
    parser.add_argument("--flop-random", action="store_true", help="start the case with random flop states instead of X")
    args = parser.parse_args()

    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            raise SystemExit(f"gls: FAILED, {tool} is not on PATH")
    config = SHIPPED_BUILDS[args.build]
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    limit = int(args.memory_limit * 2**30)
    netlist = args.netlist.resolve()
    started = time.monotonic()
    peaks = []
    try:
        check_netlist(netlist)
        steps = args.steps.split()
        unknown = set(steps) - {"reset", "test"}
        if unknown or not steps:
            raise GlsError(f"unknown steps {' '.join(sorted(unknown))}, expected reset and test")
        cone = None
        if "reset" in steps:
            cone = control_cone(netlist, out, limit)
            vvp = compile_reset_bench(cone, out, limit)
            peaks.append(compile_reset_bench.peak)
            for cycles in [int(value) for value in args.reset_cycles.split(",")]:
                peaks.append(run_reset(vvp, out, config, cycles, args.check_cycles, limit))
        if "test" in steps:
            test_module, _, testcase = args.case.partition(".")
            if args.case_netlist == "cone":
                cone = cone or control_cone(netlist, out, limit)
            peaks.append(run_test(cone if args.case_netlist == "cone" else netlist, out, config, test_module, testcase, args.seed, args.timeout, limit, args.ram_random, args.flop_random))
    except GlsError as error:
        print(f"gls: FAILED, {error}", flush=True)
        raise SystemExit(1) from None
    log(f"PASS in {time.monotonic() - started:.0f} s, peak simulator memory {max(peaks) / 2**30:.2f} GB")


if __name__ == "__main__":
    main()
