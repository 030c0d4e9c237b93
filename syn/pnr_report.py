#!/usr/bin/env python3
"""Layout results of the units"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"

# Lines of plm_timing_final.txt
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
CHECK = NUMBER + r" ps, total " + NUMBER + r" ps, ([0-9]+) endpoints"
FINAL_LINES = {
    "counts": r"cells ([0-9]+), flops ([0-9]+), macros ([0-9]+), area " + NUMBER + " um2",
    "utilization": r"utilization " + NUMBER + r" %, core area " + NUMBER + " um2",
    "setup WC": r"setup WC " + CHECK,
    "hold WC": r"hold WC " + CHECK,
    "setup BC": r"setup BC " + CHECK,
    "hold BC": r"hold BC " + CHECK,
    "latency WC": r"clock latency WC " + NUMBER + " to " + NUMBER + " ps",
    "latency BC": r"clock latency BC " + NUMBER + " to " + NUMBER + " ps",
    "unrouted": r"unrouted nets ([0-9]+)",
    "hold buffers": r"hold buffers ([0-9]+)",
}

# Lines of the GNU time record
TIME_LINES = {
    "elapsed": r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)",
    "peak": r"Maximum resident set size \(kbytes\): ([0-9]+)",
    "status": r"Exit status: ([0-9]+)",
}

HEADER = (
    f"{'unit':<18} {'cells':>7} {'area_um2':>9} {'util%':>5} {'WNS_WC':>7} {'TNS_WC':>8} "
    f"{'WHS_BC':>7} {'WHS_WC':>7} {'WNS_BC':>7} {'unrouted':>8} {'DRC':>4} {'hold_buf':>8} "
    f"{'min':>5} {'GB':>5}  result"
)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(encoding="utf-8", errors="replace")


def match_lines(path, text, patterns):
    values = {}
    for name, pattern in patterns.items():
        found = re.findall(r"^\s*" + pattern + r"\s*$", text, re.M)
        if len(found) != 1:
            raise ReportError(f"{path}: expected one '{name}' line, found {len(found)}")
        values[name] = found[0]
    return values


def minutes(elapsed):
    seconds = 0.0
    for field in elapsed.split(":"):
        seconds = seconds * 60 + float(field)
    return seconds / 60


def read_unit(work, variant, unit):
    reports = work / "reports" / PLATFORM / unit / variant
    logs = work / "logs" / PLATFORM / unit / variant

    # Read the final timing and routing checks
    final_path = reports / "plm_timing_final.txt"
    final_text = read_text(final_path)
    final = match_lines(final_path, final_text, FINAL_LINES)
    if "\nfinal checks\n" not in final_text:
        raise ReportError(f"{final_path}: no final checks section")
    for line in final_text.split("\nfinal checks\n", 1)[1].splitlines():
        if line.strip() and not any(re.fullmatch(pattern, line.strip()) for pattern in FINAL_LINES.values()):
            raise ReportError(f"{final_path}: cannot read the line '{line.strip()}'")

    # Read the router's own violation count and its report
    route_path = logs / "5_2_route.json"
    try:
        route = json.loads(read_text(route_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{route_path}: {error}") from error
    key = "detailedroute__route__drc_errors"
    if not isinstance(route.get(key), int):
        raise ReportError(f"{route_path}: no integer {key}")
    drc = route[key]
    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        raise ReportError(f"missing {drc_path}")
    listed = len(re.findall(r"^\s*violation type:", read_text(drc_path), re.M))
    if listed != drc:
        raise ReportError(f"{drc_path}: lists {listed} violations, the router counted {drc}")

    # Cross-check the worst slacks with the flow's own final metrics
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}") from error
    for check, names in (("setup", ("setup WC", "setup BC")), ("hold", ("hold WC", "hold BC"))):
        key = f"finish__timing__{check}__ws"
        if not isinstance(metrics.get(key), (int, float)):
            raise ReportError(f"{metrics_path}: no number {key}")
        worst = min(float(final[name][0]) for name in names)
        if abs(metrics[key] - worst) > 0.5:
            raise ReportError(
                f"{metrics_path}: {key} is {metrics[key]:.1f} ps, the final report gives {worst:.1f} ps"
            )

    # Read the run time and peak memory of the make target
    time_path = work / f"{unit}.{variant}.pnr.time"
    timing = match_lines(time_path, read_text(time_path), TIME_LINES)
    if timing["status"] != "0":
        raise ReportError(f"{time_path}: the flow exited with status {timing['status']}")

    commit_path = work / f"{unit}.{variant}.pnr.commit"
    commit = read_text(commit_path).strip()
    if not commit:
        raise ReportError(f"{commit_path} is empty")

    return {
        "cells": int(final["counts"][0]),
        "area": float(final["counts"][3]),
        "utilization": float(final["utilization"][0]),
        "setup WC": float(final["setup WC"][0]),
        "tns WC": float(final["setup WC"][1]),
        "hold BC": float(final["hold BC"][0]),
        "hold WC": float(final["hold WC"][0]),
        "setup BC": float(final["setup BC"][0]),
        "tns BC": float(final["setup BC"][1]),
        "hold tns": float(final["hold WC"][1]) + float(final["hold BC"][1]),
        "latency BC": tuple(float(value) for value in final["latency BC"]),
        "latency WC": tuple(float(value) for value in final["latency WC"]),
        "unrouted": int(final["unrouted"]),
        "hold buffers": int(final["hold buffers"]),
        "drc": drc,
        "minutes": minutes(timing["elapsed"]),
        "peak": int(timing["peak"]) / 2**20,
        "commit": commit,
    }


def failures(row):
    reasons = []
    if row["unrouted"]:
        reasons.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        reasons.append(f"{row['drc']} DRC violations")
    for name in ("setup WC", "setup BC", "hold WC", "hold BC"):
        if row[name] < 0:
            reasons.append(f"{name} {row[name]:.1f} ps")
    return reasons


def main():
    parser = argparse.ArgumentParser(description="Print the layout results of the units")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    status = 0
    lines = []
    for unit in args.units:
        print(f"pnr report: reading {unit}", file=sys.stderr)
        try:
            row = read_unit(args.work, args.variant, unit)
        except ReportError as error:
            lines.append(f"{unit:<18} UNREADABLE: {error}")
            status = 2
            continue
        reasons = failures(row)
        result = "pass" if not reasons else "FAIL: " + ", ".join(reasons)
        if reasons:
            status = max(status, 1)
        lines.append(
            f"{unit:<18} {row['cells']:>7} {row['area']:>9.1f} {row['utilization']:>5.1f} "
            f"{row['setup WC']:>7.1f} {row['tns WC']:>8.1f} {row['hold BC']:>7.1f} "
            f"{row['hold WC']:>7.1f} {row['setup BC']:>7.1f} {row['unrouted']:>8} {row['drc']:>4} "
            f"{row['hold buffers']:>8} {row['minutes']:>5.1f} {row['peak']:>5.2f}  {result}"
        )
        lines.append(
            f"{'':<18} clock latency BC {row['latency BC'][0]:.1f} to {row['latency BC'][1]:.1f} ps, "
            f"WC {row['latency WC'][0]:.1f} to {row['latency WC'][1]:.1f} ps, commit {row['commit']}"
        )
    print(HEADER)
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
