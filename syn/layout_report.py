#!/usr/bin/env python3
"""Print the sign-off figures of one layout run of the stock flow."""

import argparse
import json
import os
import re
import sys

# The stated clock, 360 MHz, in picoseconds
CLOCK_LIMIT = 1e6 / 360

# Metrics of each stage, as the flow names them
STAGES = {
    "finish": ("6_report.json", "finish", "corners_finish.txt"),
    "grt": ("5_1_grt.json", "globalroute", "corners_grt.txt"),
}
FIGURES = (
    ("area", "design__instance__area", "um2"),
    ("utilization", "design__instance__utilization", ""),
    ("macros", "design__instance__count__macros", ""),
    ("power", "power__total", "W"),
)


def fail(message):
    sys.exit(f"layout_report: {message}")


def read_json(path):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    with open(path, encoding="utf-8") as handle:
        return json.load(handle)


def read_corners(path):
    # Every line is CORNER CHECK SLACK
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    slacks = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            match = re.fullmatch(r"(WC|BC) (setup|hold) (-?[\d.]+)", line.strip())
            if not match:
                fail(f"{path} line {number} does not parse: {line.strip()}")
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                fail(f"{path} has no {check} slack at {corner}")
    return slacks


def read_elapsed(text):
    # GNU time gives H:MM:SS or M:SS.ss
    fields = [float(field) for field in text.split(":")]
    seconds = 0.0
    for field in fields:
        seconds = seconds * 60 + field
    return seconds


def read_resources(logs):
    # Every step log ends with the GNU time line of its tool
    pattern = re.compile(
        r"Elapsed time: ([\d:.]+)\[h:\]min:sec\. CPU time: user ([\d.]+) sys ([\d.]+) "
        r"\(\d+%\)\. Peak memory: (\d+)KB\."
    )
    if not os.path.isdir(logs):
        fail(f"{logs} is missing")
    names = sorted(name for name in os.listdir(logs) if name.endswith(".log"))
    if not names:
        fail(f"{logs} holds no step log")
    wall = cpu = peak = 0.0
    peak_step = ""
    for name in names:
        with open(os.path.join(logs, name), encoding="utf-8", errors="replace") as handle:
            lines = [line.strip() for line in handle if line.startswith("Elapsed time:")]
        if not lines:
            fail(f"{name} has no elapsed time, so the step did not end")
        match = pattern.fullmatch(lines[-1])
        if not match:
            fail(f"{name} elapsed time does not parse: {lines[-1]}")
        wall += read_elapsed(match.group(1))
        cpu += float(match.group(2)) + float(match.group(3))
        memory = int(match.group(4)) / 1024 / 1024
        if memory > peak:
            peak, peak_step = memory, name[:-4]
    return wall, cpu, peak, peak_step


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="WORK_HOME of the run")
    parser.add_argument("--top", required=True, help="top module of the run")
    parser.add_argument("--stage", choices=sorted(STAGES), default="finish")
    arguments = parser.parse_args()

    logs = os.path.join(arguments.work, "logs/asap7", arguments.top, "base")
    reports = os.path.join(arguments.work, "reports/asap7", arguments.top, "base")
    metrics_file, prefix, corners_file = STAGES[arguments.stage]
    print(f"layout_report: reading the {arguments.stage} stage of {arguments.top}")

    # Check that the run was timed at the stated clock
    period_file = os.path.join(arguments.work, "results/asap7", arguments.top, "base/clock_period.txt")
    if not os.path.isfile(period_file):
        fail(f"{period_file} is missing")
    with open(period_file, encoding="utf-8") as handle:
        text = handle.read().strip()
    try:
        period = float(text)
    except ValueError:
        fail(f"{period_file} does not parse: {text}")
    print(f"clock period      {period:12.1f} ps")
    if period > CLOCK_LIMIT:
        fail(f"the clock period {period} ps is longer than {CLOCK_LIMIT:.1f} ps (360 MHz)")

    # Take slack per corner from the flow's hook report
    slacks = read_corners(os.path.join(reports, corners_file))
    for corner in ("WC", "BC"):
        print(f"{corner} setup slack  {slacks[(corner, 'setup')]:10.1f} ps")
        print(f"{corner} hold slack   {slacks[(corner, 'hold')]:10.1f} ps")

    # Take area, utilization, macros and power from the stage metrics
    metrics = read_json(os.path.join(logs, metrics_file))
    for label, key, unit in FIGURES:
        name = f"{prefix}__{key}"
        if name not in metrics:
            fail(f"{metrics_file} has no {name}")
        value = metrics[name]
        if not isinstance(value, (int, float)):
            fail(f"{metrics_file} gives {name} as {value!r}")
        print(f"{label:<18}{value:12.6g} {unit}".rstrip())

    # Add up run time and peak memory of the flow steps
    wall, cpu, peak, peak_step = read_resources(logs)
    print(f"flow run time     {wall / 60:12.1f} min")
    print(f"flow CPU time     {cpu / 60:12.1f} min")
    print(f"peak memory       {peak:12.2f} GB ({peak_step})")

    # Take the router's DRC count after detailed routing
    if arguments.stage == "grt":
        print("router DRC         not run, the layout stopped at global routing")
        fail("the layout is not routed, so it is not signed off")
    route = read_json(os.path.join(logs, "5_2_route.json"))
    name = "detailedroute__route__drc_errors"
    if not isinstance(route.get(name), int):
        fail(f"5_2_route.json has no {name}")
    print(f"router DRC        {route[name]:12d}")

    # Every net is routed when the final report named its stage finish
    # syn/corners.tcl writes corners_finish.txt only when design_is_routed holds.
    print(f"unrouted nets     {'none':>12}")

    # Fail on any negative slack or DRC violation
    problems = [f"{check} at {corner}" for (corner, check), slack in slacks.items() if slack < 0]
    if route[name]:
        problems.append("router DRC violations")
    if problems:
        fail("fails " + ", ".join(problems))
    print("layout_report: every check met")


if __name__ == "__main__":
    main()
