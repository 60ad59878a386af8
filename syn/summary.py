#!/usr/bin/env python3
"""Collect synthesis and timing figures and print them as a table."""

import argparse
import hashlib
import json
import os
import re
import sys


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
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            key, _, value = line.rstrip("\n").partition(" ")
            figures[key] = value
    for key in ("slack", "tns", "hold_slack", "start", "end", "levels"):
        if key not in figures:
            sys.exit(f"summary: {path} has no {key}")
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
    cells, area = read_stat(arguments.stat)
    timing = read_timing(arguments.timing)
    sources = {}
    if arguments.design_json and arguments.hashes:
        sources = read_used_sources(arguments.design_json, arguments.hashes)
    print(
        json.dumps(
            {
                "name": arguments.name,
                "cells": cells,
                "area": area,
                "slack": float(timing["slack"]),
                "tns": float(timing["tns"]),
                "hold_slack": float(timing["hold_slack"]),
                "start": timing["start"],
                "end": timing["end"],
                "levels": int(timing["levels"]),
                "synth_seconds": arguments.synth_seconds,
                "total_seconds": arguments.total_seconds,
                "started": arguments.started,
                "memory_limit": arguments.memory_limit,
                "sources": sources,
            },
            indent=2,
        )
    )


def table(arguments):
    rows = []
    for path in arguments.summaries:
        with open(path, encoding="utf-8") as handle:
            rows.append(json.load(handle))

    header = ("design", "cells", "area um2", "WNS ps", "TNS ps", "levels", "time s")
    lines = []
    for row in rows:
        lines.append(
            (
                row["name"],
                str(row["cells"]),
                f"{row['area']:.1f}",
                f"{row['slack']:.1f}",
                f"{row['tns']:.1f}",
                str(row["levels"]),
                str(row["total_seconds"]),
            )
        )
    widths = [max(len(item) for item in column) for column in zip(header, *lines)]
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)))
    for line in lines:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)))

    # List the worst path of every design
    print()
    for row in rows:
        state = "met" if row["slack"] >= 0 else "FAILS"
        print(f"{row['name']}: {state}, worst path {row['start']} -> {row['end']}")

    # Name the runs that needed a larger flop array than the flow allows
    waived = [row for row in rows if row.get("memory_limit", 4096) > 4096]
    if waived:
        print()
    for row in waived:
        print(f"{row['name']}: flop array limit raised to {row['memory_limit']} bits")

    failing = [row["name"] for row in rows if row["slack"] < 0]
    print()
    print(f"{len(rows) - len(failing)} met, {len(failing)} failing at 2780 ps")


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

    stale_parser = commands.add_parser("stale")
    stale_parser.add_argument("summaries", nargs="+")

    arguments = parser.parse_args()
    if arguments.command == "record":
        record(arguments)
    elif arguments.command == "table":
        table(arguments)
    else:
        sys.exit(stale(arguments))


if __name__ == "__main__":
    main()
