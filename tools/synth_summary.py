#!/usr/bin/env python3
"""Synthesis summary table from gatesyn's reports."""

import argparse
import re
import sys
from pathlib import Path

GROUP_NOTES = {
    "top": "registers of kh_ifu outside the units (safe-state synchronizer, APB)",
    "outputs": "output ports of kh_ifu",
}


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


def parse_results(path):
    fields = {}
    patterns = {
        "cells": r"^cells (\d+)$",
        "registers": r"^registers (\d+)$",
        "area": r"^area ([0-9.]+)$",
        "worst_slack": r"^worst slack (-?[0-9.]+)$",
        "total_negative_slack": r"^total negative slack (-?[0-9.]+)$",
        "cpu_seconds": r"^cpu ([0-9.]+) s$",
        "peak_memory_mb": r"^peak memory (\d+) MB$",
    }
    for line in read_report(path).splitlines():
        for key, pattern in patterns.items():
            match = re.match(pattern, line.strip())
            if match:
                fields[key] = match.group(1)
    missing = [key for key in patterns if key not in fields]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return fields


PATH_LINE = re.compile(
    r"^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+([v^])\s+(\d+)\s+([0-9.]+)\s+([0-9.]+)\s+"
    r"(\S+)(?: \((port)\)| -> (\S+) \((\S+)\))\s+(\S+)$"
)


def parse_path(path):
    """One path of report_checks in its full format."""
    lines = read_report(path).splitlines()
    result = {"cells": []}
    state = "endpoint"
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        stripped = line.strip()
        if not stripped:
            continue
        if state == "endpoint":
            match = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+)$", stripped)
            if not match:
                raise ReportError(f"{where}: expected the endpoint line, read '{stripped}'")
            result["endpoint"] = match.group(1)
            result["slack"] = float(match.group(2))
            state = "startpoint"
        elif state == "startpoint":
            match = re.match(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$", stripped)
            if not match:
                raise ReportError(f"{where}: expected the startpoint line, read '{stripped}'")
            result["startpoint"] = match.group(1)
            state = "header"
        elif state == "header":
            if not re.match(r"^delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$", stripped):
                raise ReportError(f"{where}: expected the column header, read '{stripped}'")
            state = "launch"
        elif state == "launch" and re.match(r"^(-?[0-9.]+)\s+(-?[0-9.]+)\s+input delay and latency$", stripped):
            result["launch"] = "the input delay"
            state = "steps"
        elif state in ("launch", "steps"):
            if state == "launch":
                result["launch"] = "the clock edge"
                state = "steps"
            match = re.match(r"^(-?[0-9.]+)\s+arrival at (\S+) \((\S+)\)$", stripped)
            if match:
                result["arrival"] = float(match.group(1))
                result["end_cell"] = match.group(3)
                state = "required"
                continue
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{where}: cannot read path line '{stripped}'")
            if match.group(8) is None:
                result["cells"].append(
                    {
                        "instance": match.group(7).rpartition("/")[0],
                        "cell": match.group(10),
                        "delay": float(match.group(1)),
                        "time": float(match.group(2)),
                        "fanout": int(match.group(4)),
                    }
                )
        elif state == "required":
            match = re.match(r"^(-?[0-9.]+)\s+required$", stripped)
            if not match:
                raise ReportError(f"{where}: expected the required time, read '{stripped}'")
            result["required"] = float(match.group(1))
            state = "slack"
        elif state == "slack":
            match = re.match(r"^(-?[0-9.]+)\s+slack \((met|violated)\)$", stripped)
            if not match:
                raise ReportError(f"{where}: expected the slack line, read '{stripped}'")
            if abs(float(match.group(1)) - result["slack"]) > 1e-3:
                raise ReportError(f"{where}: slack differs from the endpoint line")
            state = "done"
        else:
            raise ReportError(f"{where}: unexpected line after the slack: '{stripped}'")
    if state != "done":
        raise ReportError(f"{path}: the path ends before its slack")
    return result


def parse_group(directory, name):
    """The worst path of a group, None if it is not in the design, "none" if nothing is timed."""
    path = directory / "reports" / f"unit_{name}.rpt"
    text = read_report(path)
    if text.strip() == f"not instantiated: {name}":
        if name in ("top", "outputs"):
            return None
        raise ReportError(f"{path}: the unit {name} is not instantiated in the synthesized tree")
    if text.strip() == "no path is found":
        if name in ("top", "outputs"):
            return "none"
        raise ReportError(f"{path}: no timed path ends in {name}")
    return parse_path(path)


# The path count that synth.tcl asks of the failing-endpoint report
FAILING_PATH_LIMIT = 100000


def parse_failing(path, groups):
    """Count the failing endpoints of each group from the one-line format."""
    text = read_report(path)
    counts = {name: 0 for name in groups}
    if text.strip() == "no path is found":
        return counts
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        match = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")
        if float(match.group(2)) >= 0:
            raise ReportError(f"{path}:{number}: endpoint with positive slack among the failing")
        counts[group_of(match.group(1), groups)] += 1
    return counts


def group_of(endpoint, groups):
    units = [name for name in groups if name not in ("top", "outputs")]
    for unit in units:
        if endpoint.startswith(unit + "."):
            return unit
    if "/" not in endpoint:
        return "outputs"
    return "top"


def parse_estimate(log_path):
    text = read_report(log_path)
    match = re.search(
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); the clock of (\d+) ps is "
        r"(met with (\d+) ps to spare|missed by (\d+) ps)",
        text,
    )
    if not match:
        raise ReportError(f"{log_path}: no FLOW-040 line with the estimate of the layout")
    out_of_reach = "[FLOW-042]" in text
    if match.group(6) is not None:
        return int(match.group(4)), int(match.group(6)), out_of_reach
    return int(match.group(4)), -int(match.group(7)), out_of_reach


def describe_logic(cells):
    """Cell kinds on a path in order, with repeats folded, e.g. AND2x2 x3."""
    kinds = []
    for cell in cells:
        kind = re.sub(r"_ASAP7_75t_[A-Z]+$", "", cell["cell"])
        if kinds and kinds[-1][0] == kind:
            kinds[-1][1] += 1
        else:
            kinds.append([kind, 1])
    return " ".join(kind if count == 1 else f"{kind}*{count}" for kind, count in kinds)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="synthesis build folder")
    parser.add_argument("--units", required=True, help="unit instances of the top, in order")
    parser.add_argument("--source", required=True, help="the commit whose sources were synthesized")
    args = parser.parse_args()

    print(f"synth_summary: reading the reports in {args.dir}", flush=True)
    groups = args.units.split() + ["top", "outputs"]
    try:
        results = parse_results(args.dir / "reports" / "results.rpt")
        estimate_period, estimate_slack, out_of_reach = parse_estimate(args.dir / "synth.log")
        paths = {name: parse_group(args.dir, name) for name in groups}
        failing = parse_failing(args.dir / "reports" / "failing_endpoints.rpt", groups)
        wall = read_report(args.dir / "wall_seconds.txt").strip()
        if not wall.isdigit():
            raise ReportError(f"{args.dir / 'wall_seconds.txt'}: '{wall}' is no number of seconds")
    except ReportError as error:
        print(f"synth_summary: FAIL: {error}", file=sys.stderr)
        return 1

    total_failing = sum(failing.values())
    if float(results["worst_slack"]) < 0 and total_failing == 0:
        print(
            f"synth_summary: FAIL: results.rpt gives a worst slack of {results['worst_slack']} ps, "
            "but the failing-endpoint report lists no endpoint",
            file=sys.stderr,
        )
        return 1
    if total_failing >= FAILING_PATH_LIMIT:
        print(
            f"synth_summary: FAIL: the failing-endpoint report stopped at its limit of "
            f"{FAILING_PATH_LIMIT} paths, so the count is cut short",
            file=sys.stderr,
        )
        return 1

    present = [name for name in groups if isinstance(paths[name], dict)]
    worst = min(paths[name]["slack"] for name in present)
    if abs(worst - float(results["worst_slack"])) > 1e-3:
        print(
            f"synth_summary: FAIL: the worst group slack {worst:.1f} ps is not the worst slack "
            f"{results['worst_slack']} ps of results.rpt",
            file=sys.stderr,
        )
        return 1

    out = []
    out.append(f"Synthesis of kh_ifu at ASAP7's slow corner (RVT), clock {estimate_period} ps")
    out.append(f"Sources: commit {args.source}")
    out.append("")
    out.append(f"Cells            {results['cells']} ({results['registers']} registers)")
    out.append(f"Area             {float(results['area']):.1f} um2")
    out.append(f"Worst slack      {float(results['worst_slack']):.1f} ps (ideal clock, wires by fan-out)")
    out.append(f"Total neg. slack {float(results['total_negative_slack']):.1f} ps")
    out.append(
        f"Layout estimate  {estimate_slack:+d} ps at {estimate_period} ps "
        "(estimated wires, clock tree and port buffers)"
    )
    if out_of_reach:
        out.append("                 The clock is out of reach (FLOW-042), so other paths may miss by as much")
    out.append(f"Run time         {wall} s wall, {results['cpu_seconds']} s CPU")
    out.append("")
    header = f"{'Group':<12} {'Slack ps':>9} {'Failing':>8}  {'Start point':<44} End point"
    out.append(header)
    out.append("-" * len(header))
    for name in groups:
        path = paths[name]
        if path is None:
            out.append(f"{name:<12} {'-':>9} {'-':>8}  not instantiated in this tree")
            continue
        if path == "none":
            out.append(f"{name:<12} {'-':>9} {failing[name]:>8}  no timed path ends here")
            continue
        out.append(
            f"{name:<12} {path['slack']:>9.1f} {failing[name]:>8}  {path['startpoint']:<44} "
            f"{path['endpoint']}"
        )
    out.append("")
    out.append("Failing is the number of endpoints with negative slack. The group 'top' holds")
    out.append(f"{GROUP_NOTES['top']}, and 'outputs' the {GROUP_NOTES['outputs']}.")

    violated = [name for name in present if paths[name]["slack"] < 0]
    for name in violated:
        path = paths[name]
        logic = path["cells"]
        if logic and path["startpoint"].startswith(logic[0]["instance"] + "/"):
            logic = logic[1:]
        out.append("")
        out.append(f"{name}: {path['slack']:.1f} ps, {len(logic)} cells after {path['launch']}")
        out.append(f"  from {path['startpoint']}")
        out.append(f"  to   {path['endpoint']}")
        out.append(f"  logic: {describe_logic(logic)}")

    text = "\n".join(out) + "\n"
    (args.dir / "timing_summary.txt").write_text(text)
    print(text, end="")
    print(f"synth_summary: wrote {args.dir / 'timing_summary.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
