#!/usr/bin/env python3
"""Collect synthesis and timing figures and print them as a table."""

import argparse
import hashlib
import json
import os
import re
import sys
import time


def read_stat(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()

    # Take the totals of the top module, which Yosys prints last
    cells = re.findall(r"^\s*(\d+)\s+[\d.Ee+-]*\s*cells\s*$", text, re.M)
    if not cells:
        cells = re.findall(r"Number of cells:\s+(\d+)", text)
    area = re.findall(r"Chip area for (?:top )?module '[^']*':\s+([\d.]+)", text)
    if not cells or not area:
        sys.exit(f"summary: {path} has no cell count or chip area")
    return int(cells[-1]), float(area[-1])


def read_timing(path):
    # Every line of the STA figures must parse, and every figure must be there
    figures = {"macros": {}, "paths": []}
    patterns = {
        "slack": r"slack (-?[\d.]+)",
        "tns": r"tns (-?[\d.]+)",
        "hold_slack": r"hold_slack (-?[\d.]+)",
        "leaves": r"leaves (\d+)",
        "flops": r"flops (\d+)",
    }
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            macro = re.fullmatch(r"macro (\S+) (\d+)", line)
            setup_path = re.fullmatch(r"path (-?[\d.]+) (\d+) (\S+) (\S+)", line)
            if macro:
                figures["macros"][macro.group(1)] = int(macro.group(2))
                continue
            if setup_path:
                figures["paths"].append(
                    {
                        "slack": float(setup_path.group(1)),
                        "levels": int(setup_path.group(2)),
                        "start": setup_path.group(3),
                        "end": setup_path.group(4),
                    }
                )
                continue
            for key, pattern in patterns.items():
                match = re.fullmatch(pattern, line)
                if match:
                    figures[key] = match.group(1)
                    break
            else:
                sys.exit(f"summary: {path} line {number} does not parse: {line}")
    missing = [key for key in patterns if key not in figures]
    if missing:
        sys.exit(f"summary: {path} has no {', '.join(missing)}")
    if not figures["paths"]:
        sys.exit(f"summary: {path} has no setup path")
    return figures


def read_used_sources(design_json, hashes_path):
    # Take the files that the elaborated design refers to
    with open(design_json, encoding="utf-8") as handle:
        design = json.load(handle)
    base = os.path.dirname(os.path.abspath(hashes_path))
    used = set()
    for module in design["modules"].values():
        for item in list(module["cells"].values()) + [module]:
            source = item.get("attributes", {}).get("src")
            if source:
                for part in source.split("|"):
                    used.add(os.path.normpath(os.path.join(base, part.split(":")[0])))

    hashes = {}
    with open(hashes_path, encoding="utf-8") as handle:
        for line in handle:
            digest, path = line.split(maxsplit=1)
            hashes[os.path.normpath(path.strip())] = digest
    # Add the packages and interfaces that used files name, which own no cell
    texts = {}
    growing = True
    while growing:
        growing = False
        for path in hashes:
            if path in used or not path.endswith(".sv"):
                continue
            stem = os.path.splitext(os.path.basename(path))[0]
            for user in list(used):
                if user.endswith(".sv") and user in hashes:
                    if user not in texts:
                        with open(user, encoding="utf-8") as handle:
                            texts[user] = handle.read()
                    if re.search(rf"\b{re.escape(stem)}\b", texts[user]):
                        used.add(path)
                        growing = True
                        break

    # Count the flow settings as used by every run
    used.update(path for path in hashes if not path.endswith(".sv"))
    return {path: hashes[path] for path in sorted(used) if path in hashes}


def record(arguments):
    _, area = read_stat(arguments.stat)
    timing = read_timing(arguments.timing)
    sources = {}
    if arguments.design_json and arguments.hashes:
        sources = read_used_sources(arguments.design_json, arguments.hashes)
    print(
        json.dumps(
            {
                "name": arguments.name,
                "commit": arguments.commit,
                "cells": int(timing["leaves"]),
                "area": area,
                "flops": int(timing["flops"]),
                "macros": timing["macros"],
                "slack": float(timing["slack"]),
                "tns": float(timing["tns"]),
                "hold_slack": float(timing["hold_slack"]),
                "paths": timing["paths"],
                "synth_seconds": arguments.synth_seconds,
                "total_seconds": arguments.total_seconds,
                "started": arguments.started,
                "memory_limit": arguments.memory_limit,
                "sources": sources,
            },
            indent=2,
        )
    )


def macro_text(row):
    if not row["macros"]:
        return "none"
    return " ".join(f"{count}x{name.split('_', 1)[1]}" for name, count in sorted(row["macros"].items()))


def table(arguments):
    rows = []
    for path in arguments.summaries:
        with open(path, encoding="utf-8") as handle:
            rows.append(json.load(handle))

    header = ("design", "commit", "cells", "area um2", "flops", "macros", "WNS WC ps", "TNS ps", "hold BC ps", "time s")
    lines = []
    for row in rows:
        lines.append(
            (
                row["name"],
                row["commit"],
                str(row["cells"]),
                f"{row['area']:.1f}",
                str(row["flops"]),
                macro_text(row),
                f"{row['slack']:.1f}",
                f"{row['tns']:.1f}",
                f"{row['hold_slack']:.1f}",
                str(row["total_seconds"]),
            )
        )
    widths = [max(len(item) for item in column) for column in zip(header, *lines)]
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)))
    for line in lines:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)))

    # List the three worst setup paths of every design
    print()
    for row in rows:
        state = "met" if row["slack"] >= 0 and row["hold_slack"] >= 0 else "FAILS"
        print(f"{row['name']}: {state}")
        for path in row["paths"]:
            print(f"  {path['slack']:8.1f} ps  {path['levels']:3d} levels  {path['start']} -> {path['end']}")

    # Name the runs that needed a larger flop array than the flow allows
    waived = [row for row in rows if row.get("memory_limit", 4096) > 4096]
    if waived:
        print()
    for row in waived:
        print(f"{row['name']}: flop array limit raised to {row['memory_limit']} bits")

    failing = [row["name"] for row in rows if row["slack"] < 0 or row["hold_slack"] < 0]
    print()
    print(f"{len(rows) - len(failing)} met, {len(failing)} failing at 2777 ps")


def run_date(row):
    if not row.get("started"):
        return "unknown"
    return time.strftime("%Y-%m-%d", time.gmtime(row["started"]))


def rst_table(header, lines):
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for line in [header] + lines:
        for position, text in enumerate(line):
            print(f"   {'* -' if position == 0 else '  -'} {text}".rstrip())
    print()


def rst(arguments):
    # Print the table, the worst paths and the failures as reStructuredText for the synthesis document
    rows = []
    for path in arguments.summaries:
        with open(path, encoding="utf-8") as handle:
            rows.append(json.load(handle))
    rst_table(
        ("Design", "Commit", "Date", "Cells", "Area um2", "Flops", "Macros", "WNS WC ps", "Hold BC ps"),
        [
            (
                f"``{row['name']}``",
                row["commit"],
                run_date(row),
                str(row["cells"]),
                f"{row['area']:.1f}",
                str(row["flops"]),
                macro_text(row),
                f"{row['slack']:.1f}",
                f"{row['hold_slack']:.1f}",
            )
            for row in rows
        ],
    )
    if arguments.paths:
        rst_table(
            ("Design", "Slack ps", "Levels", "Start point", "End point"),
            [
                (
                    f"``{row['name']}``" if index == 0 else "",
                    f"{path['slack']:.1f}",
                    str(path["levels"]),
                    f"``{path['start']}``",
                    f"``{path['end']}``",
                )
                for row in rows
                for index, path in enumerate(row["paths"])
            ],
        )
    for row in rows:
        failing = [path for path in row["paths"] if path["slack"] < 0]
        if not failing and row["hold_slack"] >= 0:
            continue
        print(f"``{row['name']}`` at {row['commit']}:")
        print()
        for path in failing:
            print(
                f"* {path['slack']:.1f} ps, {path['levels']} levels, ``{path['start']}`` to ``{path['end']}``"
            )
        if row["hold_slack"] < 0:
            print(f"* hold {row['hold_slack']:.1f} ps at BC")
        print()


def changed_sources(row):
    changed = []
    for source, digest in row.get("sources", {}).items():
        if not os.path.isfile(source):
            changed.append(source)
            continue
        with open(source, "rb") as handle:
            if hashlib.sha256(handle.read()).hexdigest() != digest:
                changed.append(source)
    return changed


def stale(arguments):
    # List runs whose sources have changed since they were read
    out_of_date = 0
    for path in arguments.summaries:
        with open(path, encoding="utf-8") as handle:
            row = json.load(handle)
        changed = changed_sources(row)
        if not row.get("sources"):
            print(f"{row['name']}: no source fingerprints")
            out_of_date += 1
        elif "paths" not in row or "commit" not in row:
            print(f"{row['name']}: recorded in an older format")
            out_of_date += 1
        elif changed:
            names = ", ".join(os.path.basename(source) for source in changed)
            print(f"{row['name']}: changed {names}")
            out_of_date += 1
        else:
            print(f"{row['name']}: current")
    print(f"{out_of_date} of {len(arguments.summaries)} runs are out of date")
    return 1 if out_of_date else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    record_parser = commands.add_parser("record")
    record_parser.add_argument("--name", required=True)
    record_parser.add_argument("--commit", required=True)
    record_parser.add_argument("--stat", required=True)
    record_parser.add_argument("--timing", required=True)
    record_parser.add_argument("--synth-seconds", type=int, required=True)
    record_parser.add_argument("--total-seconds", type=int, required=True)
    record_parser.add_argument("--started", type=int, default=0)
    record_parser.add_argument("--memory-limit", type=int, default=4096)
    record_parser.add_argument("--design-json")
    record_parser.add_argument("--hashes")

    table_parser = commands.add_parser("table")
    table_parser.add_argument("summaries", nargs="+")

    rst_parser = commands.add_parser("rst")
    rst_parser.add_argument("--paths", action="store_true", help="add the three worst setup paths of every run")
    rst_parser.add_argument("summaries", nargs="+")

    stale_parser = commands.add_parser("stale")
    stale_parser.add_argument("summaries", nargs="+")

    arguments = parser.parse_args()
    if arguments.command == "record":
        record(arguments)
    elif arguments.command == "table":
        table(arguments)
    elif arguments.command == "rst":
        rst(arguments)
    else:
        sys.exit(stale(arguments))


if __name__ == "__main__":
    main()
