#!/usr/bin/env python3
"""Block timing summary from the unit layouts."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

MODES = ("propagated", "balanced")
CHECKS = ("setup", "hold")
GLUE_CHECKS = ("setup", "hold")
MODE_TITLES = {"propagated": "as laid out (sign-off)", "balanced": "balanced tree (model)"}
CROSSING_ROWS = 10

# Sources of each unit besides the shared packages and the layout settings
UNIT_SOURCES = {
    "bpu": ["rtl/bpu"],
    "ftq": ["rtl/ftq"],
    "fetch": ["rtl/fetch/kh_fetch_pkg.sv", "rtl/fetch/kh_fetch_buffer.sv", "rtl/fetch/kh_fetch_window.sv",
              "rtl/fetch/kh_fetch.sv"],
    "align": ["rtl/fetch/kh_align.sv"],
    "decode": ["rtl/decode"],
    "uop_cache": ["rtl/uop_cache"],
    "deliver": ["rtl/deliver"],
    "safety": ["rtl/safety", "rtl/regs"],
}
SHARED_SOURCES = ["rtl/pkg", "rtl/shared", "syn/pnr/kh_pnr.sdc", "syn/pnr/config.mk",
                  "syn/pnr/reset_timing.tcl", "syn/pnr/unit_report.tcl"]

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
LINE_PATTERNS = {
    "corner": re.compile(r"^corner (\w+)$"),
    "laid": re.compile(r"^unit (\w+) laid (\S+)$"),
    "missing": re.compile(r"^unit (\w+) missing (\S+)$"),
    "linked": re.compile(r"^unit (\w+) linked (\d+)$"),
    "slack": re.compile(rf"^slack (\w+) (setup|hold) {NUMBER}$"),
    "cross": re.compile(rf"^cross (\w+) (setup|hold) (\w+) (\w+) {NUMBER} (\S+) (\S+)$"),
    "searched": re.compile(r"^searched (\w+) (setup|hold) (\d+)$"),
    "glue": re.compile(rf"^glue (\w+) (setup|hold) (\w+) (\w+) {NUMBER} (\S+) (\S+)$"),
    "top_cells": re.compile(r"^top_cells (\d+)$"),
    "insertion": re.compile(rf"^insertion (\w+) {NUMBER} {NUMBER} {NUMBER} (\d+)$"),
    "latency": re.compile(rf"^latency (\w+) {NUMBER}$"),
    "end": re.compile(r"^end$"),
}


class ReportError(Exception):
    pass


def parse_timing(path, corner):
    """The data lines that the timing script writes for one corner."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    result = {"laid": {}, "missing": {}, "linked": {}, "slack": {}, "cross": [], "searched": {}, "glue": {},
              "insertion": {}, "latency": {}, "top_cells": None, "end": False}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for kind, pattern in LINE_PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        fields = match.groups()
        if kind == "corner":
            if fields[0] != corner:
                raise ReportError(f"{path}:{number}: corner {fields[0]}, expected {corner}")
        elif kind == "laid":
            result["laid"][fields[0]] = fields[1]
        elif kind == "missing":
            result["missing"].setdefault(fields[0], []).append(fields[1])
        elif kind == "linked":
            result["linked"][fields[0]] = int(fields[1])
        elif kind == "slack":
            # Refuse the timer's infinite slack, which it gives a check without a timed path
            if abs(float(fields[2])) >= 1e20:
                raise ReportError(f"{path}:{number}: no timed path for {fields[1]} in {fields[0]}")
            result["slack"][(fields[0], fields[1])] = float(fields[2])
        elif kind == "cross":
            mode, check, start, end, slack, start_pin, end_pin = fields
            result["cross"].append((mode, check, start, end, float(slack), start_pin, end_pin))
        elif kind == "searched":
            result["searched"][(fields[0], fields[1])] = int(fields[2])
        elif kind == "glue":
            mode, check, start, end, slack, start_pin, end_pin = fields
            result["glue"][(mode, check)] = (start, end, float(slack), start_pin, end_pin)
        elif kind == "top_cells":
            result["top_cells"] = int(fields[0])
        elif kind == "insertion":
            result["insertion"][fields[0]] = tuple(float(value) for value in fields[1:4]) + (int(fields[4]),)
        elif kind == "latency":
            result["latency"][fields[0]] = float(fields[1])
        else:
            result["end"] = True
    if not result["end"]:
        raise ReportError(f"{path} ends early: the timing run stopped, see its log")
    if result["top_cells"] is None:
        raise ReportError(f"{path}: no top_cells line")
    # Paths through top-level cells exist only when the top level holds cells
    tables = ("slack", "glue", "searched") if result["top_cells"] > 0 else ("slack", "searched")
    for table in tables:
        checks = GLUE_CHECKS if table == "glue" else CHECKS
        missing = [f"{mode} {check}" for mode in MODES for check in checks if (mode, check) not in result[table]]
        if missing:
            raise ReportError(f"{path}: no {table} line for {', '.join(missing)}")
    return result


def stale_sources(unit, source):
    """Sources of the unit that differ between the layout's commit and the working tree."""
    commit = source.split()[0]
    paths = SHARED_SOURCES + UNIT_SOURCES[unit] + [f"syn/pnr/budgets/kh_{unit}.txt"]
    run = subprocess.run(["git", "diff", "--name-only", commit, "--"] + paths, capture_output=True, text=True)
    if run.returncode != 0:
        raise ReportError(f"git cannot compare {commit} with the working tree: {run.stderr.strip()}")
    changed = run.stdout.split()
    if "with local changes" in source:
        changed.append("local changes at layout time")
    return changed


def table(header, rows):
    widths = [max(len(line[column]) for line in [header] + rows) for column in range(len(header))]
    return ["  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip() for line in [header] + rows]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="folder of the block timing run")
    parser.add_argument("--layouts", required=True, type=Path, help="folder of the unit layouts")
    parser.add_argument("--units", required=True, help="units, separated by spaces")
    parser.add_argument("--corners", required=True, help="corners, separated by spaces")
    args = parser.parse_args()

    units = args.units.split()
    corners = args.corners.split()
    problems = []
    lines = ["Block timing of kh_ifu from the unit layouts, slacks and delays in ps",
             "The top-level wires between the units are not extracted, and the clock net from clk to the",
             "unit clock pins has no tree. The sign-off figures take every unit tree from the clock port",
             "as laid out. The balanced figures add a source latency at each unit clock pin that brings",
             "the unit's mean insertion up to the deepest one, as a model of a balanced top-level tree,",
             "and time the block ports against that deepest insertion. A path that leaves a unit and",
             "comes back has the same start and end unit. Only the sign-off figures fail the run.",
             ""]

    netlist = args.dir / "synth" / "kh_ifu.v"
    if not netlist.is_file():
        problems.append(f"the top-level netlist {netlist} is missing")

    timings = {}
    for corner in corners:
        print(f"pnr-top summary: reading {corner}", file=sys.stderr)
        try:
            timings[corner] = parse_timing(args.dir / f"timing_{corner}.txt", corner)
        except ReportError as error:
            problems.append(f"{corner}: {error}")

    # Units, with their layout commit and the sources that changed since
    rows = []
    for unit in units:
        laid = [corner for corner in timings if unit in timings[corner]["laid"]]
        missing = [corner for corner in timings if unit in timings[corner]["missing"]]
        if missing:
            problems.append(f"{unit}: no layout ({timings[missing[0]]['missing'][unit][0]} is missing)")
            rows.append([unit, "missing", "-", "-", ""])
            continue
        if not laid:
            problems.append(f"{unit}: no timing run read it")
            rows.append([unit, "-", "-", "-", ""])
            continue
        unread = [corner for corner in timings if corner not in laid]
        if unread:
            problems.append(f"{unit}: the timing at {', '.join(unread)} did not read it")
        cells = timings[laid[0]]["linked"].get(unit)
        unlinked = [corner for corner in laid if unit not in timings[corner]["linked"]]
        if unlinked:
            problems.append(f"{unit}: not linked at {', '.join(unlinked)}")
        source_file = args.layouts / unit / "source.txt"
        if source_file.is_file():
            source = source_file.read_text().strip()
            try:
                changed = stale_sources(unit, source)
            except ReportError as error:
                problems.append(f"{unit}: {error}")
                changed = ["unknown"]
            note = ", ".join(changed)
        else:
            problems.append(f"{unit}: {source_file} is missing")
            source, note = "-", ""
        rows.append([unit, "laid", str(cells) if cells is not None else "-", source, note])
    lines.append("Units")
    lines += ["  " + line for line in table(["unit", "layout", "cells", "commit", "sources changed since"], rows)]
    lines.append("")

    # Clock insertion and the model's latencies
    rows = []
    for corner, timing in timings.items():
        for unit, (mean, least, most, count) in timing["insertion"].items():
            rows.append([corner, unit, f"{mean:.1f}", f"{least:.1f}", f"{most:.1f}", str(count),
                         f"{timing['latency'].get(unit, float('nan')):.1f}"])
    if rows:
        lines.append("Clock insertion at the unit registers and macros, and the latency of the balanced model")
        lines += ["  " + line for line in table(["corner", "unit", "mean", "least", "most", "pins", "latency"],
                                                rows)]
        lines.append("")

    # Worst slacks
    header = ["clock"] + [f"{check} {corner}" for corner in timings for check in CHECKS]
    rows = []
    for mode in MODES:
        rows.append([MODE_TITLES[mode]] + [f"{timings[corner]['slack'][(mode, check)]:.2f}"
                                           for corner in timings for check in CHECKS])
    if timings:
        lines.append("Worst slack")
        lines += ["  " + line for line in table(header, rows)]
        lines.append("")

    # Paths between units and through the top-level cells
    for mode in MODES:
        rows = []
        for corner, timing in timings.items():
            for check in CHECKS:
                crossings = sorted((entry for entry in timing["cross"] if entry[0] == mode and entry[1] == check),
                                   key=lambda entry: entry[4])
                for _, _, start, end, slack, start_pin, end_pin in crossings[:CROSSING_ROWS]:
                    rows.append([corner, check, start, end, f"{slack:.2f}", start_pin, end_pin])
        if rows:
            lines.append(f"Worst path from each start unit to each end unit that passes a unit pin, "
                         f"{MODE_TITLES[mode]}, at most {CROSSING_ROWS} a check")
            lines += ["  " + line for line in table(["corner", "check", "start", "end", "slack", "startpoint",
                                                     "endpoint"], rows)]
            lines.append("")
    rows = []
    for corner, timing in timings.items():
        for mode in MODES:
            for check in GLUE_CHECKS:
                if (mode, check) not in timing["glue"]:
                    continue
                start, end, slack, start_pin, end_pin = timing["glue"][(mode, check)]
                rows.append([corner, mode, check, start, end, f"{slack:.2f}", start_pin, end_pin])
    if rows:
        lines.append("Worst path through a cell of the top level")
        lines += ["  " + line for line in table(["corner", "clock", "check", "start", "end", "slack", "startpoint",
                                                 "endpoint"], rows)]
        lines.append("")
    elif all(timing["top_cells"] == 0 for timing in timings.values()):
        lines.append("The top level holds no cell, so no path runs through one.")
        lines.append("")

    # Only the sign-off figures fail the run
    for corner, timing in timings.items():
        for check in CHECKS:
            slack = timing["slack"][("propagated", check)]
            if slack < 0:
                problems.append(f"{check} slack {slack:.2f} ps at {corner}")

    print("\n".join(lines))
    if problems:
        print("FAIL")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
