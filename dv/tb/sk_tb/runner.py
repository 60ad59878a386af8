"""Verilator builds and cocotb runs of sk_top."""

import ast
import fcntl
import hashlib
import os
import shlex
import subprocess
import sys
import time
from contextlib import contextmanager
from dataclasses import dataclass
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
TB_DIRS = [REPO_ROOT / "dv" / "tb", REPO_ROOT / "dv" / "model", REPO_ROOT / "dv" / "tests"]
TOPLEVEL = "sk_top"
WAIVER_FILE = Path("scripts") / "lint_waivers.vlt"
SIMULATION_LISTS = (Path("ram") / "sim" / "sim.f",)
TIMESCALE = ("1ns", "1ps")
DEFAULT_JOBS = 2
DEFAULT_SIM_TIMEOUT = 3600
DEFAULT_SEED = 1
DEFAULT_OPT_FAST = "-O1"
DEFAULT_PUBLIC = "ports"
COVERAGE_ARGS = ["--coverage-line", "--coverage-toggle", "--coverage-user"]

for folder in TB_DIRS:
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


class BuildError(RuntimeError):
    pass


@dataclass(frozen=True)
class BuildConfig:
    lanes: int = 512
    max_head_dim: int = 256
    max_bursts: int = 8
    btc_entries: int = 256
    filelist: str = "build_default.f"

    @property
    def parameters(self):
        return {
            "LANES": self.lanes,
            "MAX_HEAD_DIM": self.max_head_dim,
            "MAX_BURSTS": self.max_bursts,
            "BTC_ENTRIES": self.btc_entries,
        }

    @property
    def name(self):
        stem = Path(self.filelist).stem.removeprefix("build_")
        return f"{stem}_l{self.lanes}_d{self.max_head_dim}_b{self.max_bursts}_c{self.btc_entries}"

    def plusargs(self):
        return [f"+sk_{key.lower()}={value}" for key, value in self.parameters.items()] + [f"+sk_build={self.name}"]


DEFAULT_BUILD = BuildConfig()
SMALL_BUILD = BuildConfig(lanes=64, max_head_dim=64, max_bursts=1, btc_entries=16, filelist="build_small.f")

SHIPPED_BUILDS = {"default": DEFAULT_BUILD, "small": SMALL_BUILD}

# One parameter moved from the default at a time, covering each range
SWEEP_BUILDS = (
    BuildConfig(lanes=64),
    BuildConfig(lanes=128),
    BuildConfig(lanes=256),
    BuildConfig(max_head_dim=64),
    BuildConfig(max_head_dim=128),
    BuildConfig(max_bursts=1),
    BuildConfig(max_bursts=2),
    BuildConfig(max_bursts=4),
    BuildConfig(btc_entries=16),
    BuildConfig(btc_entries=64),
)

# Builds that only the coverage flow runs cases on: every head dimension at the smallest lane count
COVERAGE_BUILDS = {"lanes64": SWEEP_BUILDS[0]}


def rtl_root():
    root = Path(os.environ.get("SK_RTL_ROOT", REPO_ROOT / "rtl"))
    if not root.is_absolute():
        root = REPO_ROOT / root
    return root.resolve()


def build_root():
    root = Path(os.environ.get("SK_BUILD_DIR", REPO_ROOT / "build" / "sim"))
    if not root.is_absolute():
        root = REPO_ROOT / root
    return root.resolve()


def build_jobs():
    return int(os.environ.get("SK_BUILD_JOBS", DEFAULT_JOBS))


def opt_fast():
    """Compiler optimization of the Verilated model's fast path (Verilator's OPT_FAST)."""
    return os.environ.get("SK_OPT_FAST", DEFAULT_OPT_FAST)


def default_seed():
    return int(os.environ.get("SK_SEED", DEFAULT_SEED))


def cocotb_tests(test_file):
    """Names of the cocotb tests in a test file, in file order, read without importing it."""
    tree = ast.parse(Path(test_file).read_text())
    names = []
    for node in tree.body:
        if not isinstance(node, ast.AsyncFunctionDef):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            if ast.unparse(target) in ("cocotb.test", "test"):
                names.append(node.name)
                break
    return names


def named_build(name):
    """A shipped build, or under SK_COVERAGE=1 a coverage build too, by its name."""
    if name in SHIPPED_BUILDS:
        return SHIPPED_BUILDS[name]
    if name in COVERAGE_BUILDS and coverage_enabled():
        return COVERAGE_BUILDS[name]
    known = list(SHIPPED_BUILDS) + (list(COVERAGE_BUILDS) if coverage_enabled() else [])
    raise BuildError(f"unknown build {name}, expected one of {', '.join(known)}")


def case_builds():
    """Builds that the top-level cases run on: SK_CASE_BUILDS, or both shipped builds."""
    return tuple(os.environ.get("SK_CASE_BUILDS", "default small").split())


def sim_cases(test_file, builds=None):
    """One pytest parameter (build, cocotb test) per cocotb test of test_file and build."""
    import pytest

    names = cocotb_tests(test_file)
    if not names:
        raise BuildError(f"{test_file} has no cocotb test")
    builds = case_builds() if builds is None else builds
    return [pytest.param(named_build(build_name), name, id=f"{build_name}-{name}") for build_name in builds for name in names]


def log(message):
    print(f"[sk_tb] {message}", flush=True)


@dataclass
class SourceSet:
    sources: list
    includes: list
    defines: dict
    control_files: list
    parameters: dict = None


def _resolve(path_text, base):
    path = Path(os.path.expandvars(path_text))
    if not path.is_absolute():
        path = base / path
    return path.resolve()


def _locate(token, bases, origin):
    for base in bases:
        candidate = _resolve(token, base)
        if candidate.exists():
            return candidate
    raise BuildError(f"{origin}: {token} not found under any of {', '.join(str(base) for base in bases)}")


def read_filelist(path, root=None, sources=None, relative_to_file=False):
    """Parse a Verilator-style .f file.

    Relative paths are looked up in the repository holding the RTL root, then in
    the RTL root, then beside the file list; a file list included with -F looks
    beside itself first, as Verilator does.
    """
    root = rtl_root() if root is None else root
    path = Path(path)
    if not path.is_absolute():
        path = _locate(str(path), [root, root.parent], "file list")
    if not path.is_file():
        raise BuildError(f"file list {path} not found")
    if sources is None:
        sources = SourceSet([], [], {}, [], {})
    bases = [root.parent, root, path.parent]
    if relative_to_file:
        bases = [path.parent] + bases
    tokens = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0]
        tokens.extend(shlex.split(line))

    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token in ("-f", "-F"):
            nested_bases = [path.parent] + bases if token == "-F" else bases
            nested = _locate(tokens[index], nested_bases, path)
            index += 1
            read_filelist(nested, root, sources, relative_to_file=token == "-F")
        elif token.startswith("+incdir+"):
            sources.includes.extend(_locate(part, bases, path) for part in token[len("+incdir+") :].split("+") if part)
        elif token.startswith("-I"):
            sources.includes.append(_locate(token[2:], bases, path))
        elif token.startswith("+define+"):
            for part in token[len("+define+") :].split("+"):
                if part:
                    key, _, value = part.partition("=")
                    sources.defines[key] = value
        elif token.startswith("-D"):
            key, _, value = token[2:].partition("=")
            sources.defines[key] = value
        elif token.startswith("-G"):
            key, _, value = token[2:].partition("=")
            sources.parameters[key] = value
        elif token.startswith("-") or token.startswith("+"):
            raise BuildError(f"{path}: option {token} is not supported in a file list")
        else:
            source = _locate(token, bases, path)
            target = sources.control_files if source.suffix == ".vlt" else sources.sources
            if source not in target:
                target.append(source)
    return sources


def collect_sources(config, checkers=True):
    """Sources of one build, with the lint waivers and with the checkers unless the file list has them.

    The checkers come from checkers/checkers.f under the RTL root, or else from
    every .sv file in checkers/, bind files last.
    """
    root = rtl_root()
    sources = read_filelist(config.filelist, root)

    # Check that parameters set in the file list agree with the build
    for key, value in sources.parameters.items():
        wanted = config.parameters.get(key)
        if wanted is not None and str(wanted) != value:
            raise BuildError(f"{config.filelist} sets {key}={value}, the build {config.name} needs {wanted}")

    # Add the behavioural models of the RAM macros
    for simulation_list in SIMULATION_LISTS:
        path = root / simulation_list
        if path.is_file():
            read_filelist(path, root, sources, relative_to_file=True)

    # Apply the project lint waivers, because the build runs with -Wall and warnings are fatal
    waivers = root.parent / WAIVER_FILE
    if waivers.is_file() and waivers.resolve() not in sources.control_files:
        sources.control_files.insert(0, waivers.resolve())
    if not checkers:
        return sources
    checker_dir = root / "checkers"
    if any(checker_dir in path.parents for path in sources.sources):
        log("checkers come from the file list")
        return sources
    checker_list = checker_dir / "checkers.f"
    if checker_list.is_file():
        before = len(sources.sources)
        read_filelist(checker_list, root, sources, relative_to_file=True)
        log(f"{len(sources.sources) - before} checker files from {checker_list}")
        return sources
    found = sorted(checker_dir.glob("*.sv")) if checker_dir.is_dir() else []
    binds = [path for path in found if "bind" in path.name]
    for path in [p for p in found if p not in binds] + binds:
        if path.resolve() not in sources.sources:
            sources.sources.append(path.resolve())
    log(f"{len(found)} checker files under {checker_dir}")
    return sources


def public_signals():
    """Signals that cocotb can reach: the ports of sk_top (ports), or every signal (all, cocotb's default)."""
    value = os.environ.get("SK_PUBLIC", DEFAULT_PUBLIC)
    if value not in ("ports", "all"):
        raise BuildError(f"SK_PUBLIC={value}, expected ports or all")
    return value


def coverage_enabled():
    """SK_COVERAGE=1 builds coverage-instrumented models into their own folders."""
    return os.environ.get("SK_COVERAGE", "0") == "1"


def build_args(jobs):
    args = [
        "-Wall",
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "--verilate-jobs",
        str(jobs),
    ]
    return args + COVERAGE_ARGS if coverage_enabled() else args


def _tool_versions():
    import cocotb

    verilator = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=False)
    return f"cocotb {cocotb.__version__} {verilator.stdout.strip()}"


def _fingerprint(config, sources, args, waves):
    digest = hashlib.sha256()
    args = [arg for index, arg in enumerate(args) if arg != "--verilate-jobs" and (index == 0 or args[index - 1] != "--verilate-jobs")]
    digest.update(repr((config, args, opt_fast(), public_signals(), waves, sorted(sources.defines.items()), TIMESCALE, _tool_versions())).encode())
    for path in sources.control_files + sources.sources + sorted(sources.includes):
        digest.update(str(path).encode())
        if path.is_file():
            digest.update(path.read_bytes())
        elif path.is_dir():
            for item in sorted(path.iterdir()):
                if item.is_file():
                    digest.update(item.name.encode() + item.read_bytes())
    return digest.hexdigest()


@contextmanager
def _locked(folder):
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / ".lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def build_dir_for(config, waves=False):
    return build_root() / (config.name + ("_waves" if waves else "") + ("_cov" if coverage_enabled() else ""))


def build(config=DEFAULT_BUILD, waves=False, checkers=True):
    """Build sk_top for config once, reusing the build while its inputs are unchanged."""
    import cocotb_tools.runner as cocotb_runner

    folder = build_dir_for(config, waves)
    jobs = build_jobs()
    sources = collect_sources(config, checkers)
    args = build_args(jobs)
    stamp = folder / "sk_build.stamp"
    binary = folder / TOPLEVEL
    with _locked(folder):
        key = _fingerprint(config, sources, args, waves)
        if binary.is_file() and stamp.is_file() and stamp.read_text() == key:
            log(f"reusing build {folder}")
            return folder

        # Keep a build across source changes when asked, for repeated runs against one design snapshot
        if binary.is_file() and stamp.is_file() and os.environ.get("SK_KEEP_BUILD") == "1":
            log(f"SK_KEEP_BUILD=1: reusing build {folder} although its sources changed")
            return folder

        log(f"building {config.name} from {len(sources.sources)} sources into {folder} ({jobs} jobs, OPT_FAST={opt_fast()})")
        started = time.monotonic()
        stamp.unlink(missing_ok=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
        runner = cocotb_runner.get_runner("verilator")
        control_files = list(sources.control_files)
        if public_signals() == "ports":
            runner = _ports_only_runner()
            control_files.append(_ports_control_file(folder))

        # Pass OPT_FAST as a make command-line variable, because Vtop.mk sets it after the environment
        make_flags = os.environ.get("MAKEFLAGS")
        os.environ["MAKEFLAGS"] = f"{make_flags or ''} OPT_FAST={opt_fast()}".strip()
        try:
            runner.build(
                sources=control_files + sources.sources,
                includes=sources.includes,
                defines=sources.defines,
                parameters=config.parameters,
                build_args=args,
                hdl_toplevel=TOPLEVEL,
                build_dir=folder,
                timescale=TIMESCALE,
                waves=waves,
                log_file=folder / "build.log",
            )
        except (RuntimeError, SystemExit) as error:
            tail = _tail(folder / "build.log")
            raise BuildError(f"Verilator build of {config.name} failed: {error}\n{tail}") from None
        finally:
            if make_flags is None:
                os.environ.pop("MAKEFLAGS", None)
            else:
                os.environ["MAKEFLAGS"] = make_flags
        stamp.write_text(key)
        log(f"built {config.name} in {time.monotonic() - started:.0f} s")
    return folder


def _ports_only_runner():
    """cocotb's Verilator runner without --public-flat-rw.

    Keeping every signal public stops Verilator from optimizing the model, which then runs
    about ten times slower, and the testbench only drives and samples the ports of sk_top.
    """
    import cocotb_tools.runner as cocotb_runner

    class PortsOnlyVerilator(cocotb_runner.Verilator):
        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            return commands

    return PortsOnlyVerilator()


def _ports_control_file(folder):
    """A control file that makes the ports of sk_top public, written into the build folder."""
    path = folder / "sk_top_ports.vlt"
    path.write_text(f'`verilator_config\npublic_flat_rw -module "{TOPLEVEL}" -var "*"\n')
    return path


def _tail(path, lines=40):
    if not path.is_file():
        return ""
    return "\n".join(path.read_text(errors="replace").splitlines()[-lines:])


def _timed_runner(seconds):
    import cocotb_tools.runner as cocotb_runner

    class TimedVerilator(cocotb_runner.Verilator):
        def _get_sim_cmd_prefix(self):
            return ["timeout", "--kill-after=30", str(seconds)] + super()._get_sim_cmd_prefix()

    return TimedVerilator()


def run_cocotb(test_module, config=DEFAULT_BUILD, testcase=None, seed=None, plusargs=(), waves=False, timeout=None, checkers=True):
    """Run the cocotb tests of test_module (a module name or a list) against the build for config; fail unless every test passed.

    The seed is SK_SEED, or 1, unless given.
    """
    from cocotb_tools.check_results import get_results

    seed = default_seed() if seed is None else seed
    folder = build(config, waves=waves, checkers=checkers)
    modules = [test_module] if isinstance(test_module, str) else list(test_module)
    label = "+".join(modules) if testcase is None else f"{'+'.join(modules)}.{testcase}"
    test_dir = folder / "runs" / f"{label}.seed{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    sim_log = test_dir / "sim.log"
    seconds = int(timeout or os.environ.get("SK_SIM_TIMEOUT", DEFAULT_SIM_TIMEOUT))

    # Start every run from random flop and memory contents
    all_plusargs = [
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed + 1}",
        f"+sk_seed={seed}",
        *config.plusargs(),
        *plusargs,
    ]
    log(f"running {label} on {config.name} seed {seed} in {test_dir}")
    started = time.monotonic()
    runner = _timed_runner(seconds)
    exit_code = 0
    try:
        runner.test(
            test_module=modules,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=all_plusargs,
            build_dir=folder,
            test_dir=test_dir,
            results_xml=str(results),
            waves=waves,
            timescale=TIMESCALE,
            log_file=sim_log,
        )
    except SystemExit as error:
        exit_code = error.code if isinstance(error.code, int) else 1
    except RuntimeError:
        exit_code = 1
    collect_figures(sim_log, f"{label} on {config.name} seed {seed}")
    try:
        tests, failed = get_results(results)
    except RuntimeError as error:
        raise AssertionError(f"{label}: simulator exit code {exit_code} (124 is the {seconds} s time-out), {error}\n{_tail(sim_log)}") from None
    log(f"{label}: {tests - failed} passed, {failed} failed in {time.monotonic() - started:.0f} s")
    if tests == 0:
        raise AssertionError(f"{label}: no cocotb test ran")
    if isinstance(testcase, str) and tests != len(testcase.split(",")):
        raise AssertionError(f"{label}: {tests} cocotb tests ran for {testcase}")
    if failed:
        reasons = "\n".join(failure_messages(results))
        raise AssertionError(f"{label}: {failed} of {tests} cocotb tests failed, see {test_dir}\n{reasons}")
    if exit_code:
        raise AssertionError(f"{label}: simulator exit code {exit_code}")
    return results


def _commit():
    result = subprocess.run(["git", "-C", str(REPO_ROOT), "rev-parse", "--short", "HEAD"], capture_output=True, text=True, check=False)
    dirty = subprocess.run(["git", "-C", str(REPO_ROOT), "status", "--porcelain", "--untracked-files=no"], capture_output=True, text=True, check=False)
    commit = result.stdout.strip() or "unknown"
    return commit + ("+changes" if dirty.stdout.strip() else "")


def collect_figures(sim_log, source):
    """Print the FIGURE lines of a run and add them to figures.txt in the build root."""
    if not sim_log.is_file():
        return []
    lines = [line[line.index("FIGURE:") :].strip() for line in sim_log.read_text(errors="replace").splitlines() if line.startswith("FIGURE:")]
    if lines:
        stamp = time.strftime("%Y-%m-%d %H:%M")
        text = "".join(f"{line} [{source}, commit {_commit()}, {stamp}]\n" for line in lines)
        print(text, end="", flush=True)
        with open(build_root() / "figures.txt", "a") as handle:
            handle.write(text)
    return lines


def failure_messages(results):
    """Failure and error messages of a cocotb results file, one line each."""
    from xml.etree import ElementTree

    lines = []
    for element in ElementTree.parse(results).getroot().iter():
        if element.tag in ("failure", "error"):
            text = element.get("message") or (element.text or "").strip().splitlines()[-1:]
            lines.append(text if isinstance(text, str) else "".join(text))
    return lines


def plusarg_int(name, default):
    """Integer plusarg passed by run_cocotb, read inside the simulation."""
    import cocotb

    value = cocotb.plusargs.get(name)
    return default if value is None else int(value)


def main(names):
    """Build the named builds, so that test items find them ready."""
    for name in names or SHIPPED_BUILDS:
        try:
            config = named_build(name)
        except BuildError as error:
            raise SystemExit(str(error)) from None
        build(config)


if __name__ == "__main__":
    main(sys.argv[1:])
