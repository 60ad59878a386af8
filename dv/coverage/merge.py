#!/usr/bin/env python3
"""Merge the coverage of every simulation run."""

import argparse
import json
import subprocess
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", type=Path, required=True, help="folder holding the coverage builds")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data")
    parser.add_argument("--only", default="*", help="merge only the build folders that match this pattern (small_*, default_l64_*)")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    # Find the data of every run
    runs = sorted(path for path in args.builds.glob(f"{args.only.removesuffix('_cov')}_cov/runs/*") if path.is_dir())
    data = [run / "coverage.dat" for run in runs if (run / "coverage.dat").is_file()]
    bins = [run / "sk_bins.json" for run in runs if (run / "sk_bins.json").is_file()]
    print(f"merge: {len(runs)} runs, {len(data)} with RTL coverage data, {len(bins)} with testbench bins", flush=True)
    for run in runs:
        if not (run / "coverage.dat").is_file():
            print(f"merge: no coverage data from {run.parent.parent.name}/{run.name}", flush=True)
    if not data or not bins:
        sys.exit("merge: no coverage data found, so there is nothing to report")

    # Merge the RTL points with verilator_coverage
    merged = args.out / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], capture_output=True, text=True)
    if result.returncode or not merged.is_file():
        sys.exit(f"merge: verilator_coverage failed ({result.returncode})\n{result.stderr}")
    print(f"merge: wrote {merged}", flush=True)

    # Sum the testbench bins
    totals = {}
    for path in bins:
        for name, count in json.loads(path.read_text()).items():
            totals[name] = totals.get(name, 0) + count
    (args.out / "bins.json").write_text(json.dumps(totals, indent=1, sort_keys=True) + "\n")
    print(f"merge: wrote {args.out / 'bins.json'} with {len(totals)} bins", flush=True)

    # Annotate the sources, so that missed lines can be read in place
    result = subprocess.run(
        ["verilator_coverage", "--annotate", str(args.out / "annotated"), "--annotate-min", "1", str(merged)],
        capture_output=True,
        text=True,
    )
    if result.returncode:
        sys.exit(f"merge: verilator_coverage --annotate failed ({result.returncode})\n{result.stderr}")
    (args.out / "summary.txt").write_text(result.stdout)
    print(result.stdout, end="", flush=True)


if __name__ == "__main__":
    main()
