"""Register map agreement between the RTL package, the C header and the testbench host"""

import ast
import re
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]

# Counter names of the C header against the offsets of the counter bank
COUNTER_OFFSETS = {
    "CYCLES": "OffsetCycles",
    "R0_BEATS": "OffsetRead0Beats",
    "R1_BEATS": "OffsetRead1Beats",
    "W_BEATS": "OffsetWriteBeats",
    "JOBS_DONE": "OffsetJobsDone",
    "JOBS_FAILED": "OffsetJobsFailed",
    "BTC_HITS": "OffsetBtcHits",
    "BTC_MISSES": "OffsetBtcMisses",
    "FENCE_LAST": "OffsetFenceLast",
    "FENCE_MAX": "OffsetFenceMax",
    "RECORDS_LOST": "OffsetRecordsLost",
    "CLEAR": "OffsetClear",
}


def log(message):
    print(f"[register map] {message}", flush=True)


def sv_constants(path):
    """Sized hexadecimal localparams of a SystemVerilog file."""
    text = (REPO / path).read_text()
    pattern = re.compile(r"localparam\s+logic\s*\[[^\]]+\]\s*(\w+)\s*=\s*\d+'h([0-9A-Fa-f]+)\s*;")
    return {name: int(value, 16) for name, value in pattern.findall(text)}


def header_constants():
    """Plain and per-block offsets of the C header, blocks taken at index 0."""
    text = (REPO / "sw" / "sk_regs.h").read_text()
    plain = {name: int(value, 16) for name, value in re.findall(r"#define\s+(SK_\w+)\s+0x([0-9A-Fa-f]+)u\s*$", text, re.M)}
    offsets = {name: int(value, 16) for name, value in re.findall(r"#define\s+(SK_\w+)\([qs]\)\s+\(SK_\w+\([qs]\)\s*\+\s*0x([0-9A-Fa-f]+)u\)", text)}
    return plain, offsets


def host_constants():
    """Integer constants at the top level of the testbench host module."""
    tree = ast.parse((REPO / "dv" / "tb" / "sk_tb" / "host.py").read_text())
    values = {}
    for node in tree.body:
        if isinstance(node, ast.Assign) and len(node.targets) == 1 and isinstance(node.targets[0], ast.Name):
            if isinstance(node.value, ast.Constant) and isinstance(node.value.value, int):
                values[node.targets[0].id] = node.value.value
    return values


def test_register_map():
    package = sv_constants("rtl/sk_pkg.sv")
    counters = sv_constants("rtl/regs/sk_regs_counters.sv")
    plain, offsets = header_constants()
    host = host_constants()
    problems = []

    # Global and completion ring registers
    registers = {name: value for name, value in package.items() if name.startswith("REG_") and not name.endswith("_BASE")}
    for name, value in sorted(registers.items(), key=lambda item: item[1]):
        header = plain.get("SK_" + name, plain.get("SK_" + name[len("REG_"):]))
        if header != value:
            problems.append(f"{name}: package 0x{value:03X}, header {header}")
        if host.get(name, value) != value:
            problems.append(f"{name}: package 0x{value:03X}, host 0x{host[name]:03X}")
    log(f"{len(registers)} global and completion ring registers checked")

    # Offsets inside a descriptor ring and a configuration slot
    blocks = [name for name in package if re.match(r"(RING|SLOT)_[A-Z_]+$", name)]
    for name in blocks:
        header = offsets.get("SK_" + name)
        if header != package[name]:
            problems.append(f"{name}: package 0x{package[name]:02X}, header {header}")
        if host.get(name, package[name]) != package[name]:
            problems.append(f"{name}: package 0x{package[name]:02X}, host 0x{host[name]:02X}")
    log(f"{len(blocks)} ring and slot offsets checked")

    # Counters
    base = package["REG_COUNTER_BASE"]
    for name, offset in COUNTER_OFFSETS.items():
        expected = base + counters[offset]
        header = plain.get("SK_CNT_" + name)
        if header != expected:
            problems.append(f"{name}: counter bank 0x{expected:03X}, header {header}")
        host_name = "REG_COUNTER_CLEAR" if name == "CLEAR" else "REG_" + name
        if host.get(host_name, expected) != expected:
            problems.append(f"{name}: counter bank 0x{expected:03X}, host 0x{host[host_name]:03X}")
    log(f"{len(COUNTER_OFFSETS)} counters checked")

    assert not problems, "register map disagrees:\n" + "\n".join(problems)
