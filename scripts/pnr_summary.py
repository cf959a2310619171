#!/usr/bin/env python3
"""Layout summary of every unit."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


NUMBER = r"(-?[0-9.]+(?:e[-+]?\d+)?)"
CHECKS = ("setup", "hold")


def parse_unit_checks(path):
    """The counts, slacks and clock insertion that the layout's final hook writes."""
    patterns = {
        "cells": re.compile(r"^cells (\d+)$"),
        "macros": re.compile(r"^macros (\d+)$"),
        "unrouted": re.compile(r"^unrouted_nets (\d+)$"),
        "async": re.compile(r"^async_pins (\d+) timed (\d+) tied (\d+)$"),
        "slack": re.compile(rf"^(setup|hold)_slack (\w+) {NUMBER}$"),
        "failing": re.compile(r"^(setup|hold)_failing (\w+) (\d+)$"),
        "tns": re.compile(rf"^(setup|hold)_tns (\w+) {NUMBER}$"),
        "insertion": re.compile(rf"^clock_insertion (\w+) {NUMBER} {NUMBER} {NUMBER} (\d+)$"),
    }
    fields = {}
    text = read_text(path)
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if not match:
                continue
            if key in ("slack", "failing", "tns"):
                check, corner, value = match.groups()
                if corner not in CORNERS:
                    raise ReportError(f"{path}:{number}: unknown corner {corner}")
                if key == "failing":
                    fields[f"{check}_failing_{corner}"] = int(value)
                    break
                value = float(value)
                # Refuse the timer's infinite slack, which it gives a corner without a timed path
                if key == "slack" and abs(value) >= 1e20:
                    raise ReportError(f"{path}:{number}: no timed path for {check} at {corner}")
                name = check if key == "slack" else f"{check}_tns"
                fields[f"{name}_{corner}"] = value
            elif key == "insertion":
                corner = match.group(1)
                if corner not in CORNERS:
                    raise ReportError(f"{path}:{number}: unknown corner {corner}")
                least, mean, most = (float(value) for value in match.group(2, 3, 4))
                if not least <= mean <= most or int(match.group(5)) == 0:
                    raise ReportError(f"{path}:{number}: clock insertion out of order or of no pin")
                fields[f"insertion_{corner}"] = (least, mean, most)
            elif key == "async":
                fields["async_pins"] = int(match.group(1))
                fields["async_timed"] = int(match.group(2)) + int(match.group(3))
            else:
                fields[key] = int(match.group(1))
            break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = ["cells", "macros", "unrouted", "async_pins"]
    for corner in CORNERS:
        needed += [f"{check}{suffix}_{corner}" for check in CHECKS for suffix in ("", "_failing", "_tns")]
        needed.append(f"insertion_{corner}")
    missing = [key for key in needed if key not in fields]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")

    # Stop on counts that disagree with the worst slack
    for corner in CORNERS:
        for check in CHECKS:
            slack = fields[f"{check}_{corner}"]
            failing = fields[f"{check}_failing_{corner}"]
            tns = fields[f"{check}_tns_{corner}"]
            if (slack < 0) != (failing > 0) or (failing > 0) != (tns < 0):
                raise ReportError(f"{path}: {check} at {corner} has worst slack {slack}, {failing} failing "
                                  f"endpoints and total negative slack {tns}")
    return fields


PATH_HEADER = re.compile(r"^(setup|hold) (\w+): worst (\d+) endpoints, (\d+) failing$")
PATH_COLUMNS = re.compile(r"^slack\s+kind\s+start -> end$")
PATH_ROW = re.compile(rf"^{NUMBER}\s+(in-reg|reg-reg|reg-out|in-out)\s+(\S+) -> (\S+)$")


def parse_unit_paths(path, fields):
    """Check that the worst-path report has a non-empty section for each check and corner that
    agrees with the counts of the unit report."""
    sections = {}
    current = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        header = PATH_HEADER.match(line)
        if header:
            check, corner = header.group(1), header.group(2)
            if corner not in CORNERS or (check, corner) in sections:
                raise ReportError(f"{path}:{number}: unexpected section '{line}'")
            current = {"failing": int(header.group(4)), "slacks": []}
            sections[(check, corner)] = current
            continue
        if current is not None and PATH_COLUMNS.match(line):
            continue
        row = PATH_ROW.match(line)
        if current is None or not row:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        current["slacks"].append(float(row.group(1)))
    for corner in CORNERS:
        for check in CHECKS:
            section = sections.get((check, corner))
            if section is None or not section["slacks"]:
                raise ReportError(f"{path}: no paths for {check} at {corner}")
            if section["failing"] != fields[f"{check}_failing_{corner}"]:
                raise ReportError(f"{path}: {check} at {corner} counts {section['failing']} failing endpoints, "
                                  f"the unit report {fields[f'{check}_failing_{corner}']}")
            if abs(min(section["slacks"]) - fields[f"{check}_{corner}"]) > 0.02:
                raise ReportError(f"{path}: worst {check} path at {corner} differs from the unit report")


DRC_LINE = re.compile(r"^(violation type:|srcs:|bbox\s*=|comment:)")


def count_drc(path):
    """Violations in the router's final DRC report; an empty report has none."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_equivalence(path):
    text = read_text(path).strip()
    if text == "PASS":
        return "proved"
    if text.startswith("FAIL"):
        return text[len("FAIL"):].strip() or "failed"
    raise ReportError(f"{path}: cannot parse '{text}'")


def read_wall(path):
    seconds = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = re.match(r"^(synthesis|layout|equivalence) (\d+)$", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        seconds += int(match.group(2))
    return seconds


BUDGET_LINE = re.compile(r"kh_pnr\.sdc: budgets applied to (\d+) of (\d+) port bits of (\w+)")


def read_budgets(path, top):
    """Budgeted and total port bits, from the line that the SDC prints once it has applied them."""
    counts = {(int(match.group(1)), int(match.group(2))) for match in BUDGET_LINE.finditer(read_text(path))
              if match.group(3) == top}
    if len(counts) != 1:
        raise ReportError(f"{path}: {len(counts)} different lines on the budgets of {top}, not one")
    budgeted, total = counts.pop()
    if total == 0 or budgeted != total:
        raise ReportError(f"{path}: budgets on {budgeted} of {total} port bits of {top}")
    return total


def summarize(unit_dir, unit):
    top = f"kh_{unit}"
    failed = unit_dir / "failed.txt"
    if failed.is_file():
        raise ReportError(f"{failed.read_text().strip() or 'a step'} failed, see {unit_dir}")
    reports = unit_dir / "layout" / "reports" / PLATFORM / top / "base"
    results = unit_dir / "layout" / "results" / PLATFORM / top / "base"
    if not (results / "6_final.gds").is_file():
        raise ReportError(f"{results / '6_final.gds'} is missing")
    row = {"unit": unit}
    row["source"] = read_text(unit_dir / "source.txt").strip()
    row.update(parse_unit_checks(reports / "6_unit_checks.rpt"))
    parse_unit_paths(reports / "6_unit_paths.rpt", row)
    logs = unit_dir / "layout" / "logs" / PLATFORM / top / "base"
    row["ports"] = read_budgets(unit_dir / "synth.log", top)
    if read_budgets(logs / "1_synth.log", top) != row["ports"]:
        raise ReportError(f"synthesis and layout budgeted different port counts of {top}")
    row["drc"] = count_drc(reports / "5_route_drc.rpt")
    row["equivalence"] = read_equivalence(unit_dir / "equivalence" / "equivalence.result")
    row["wall_minutes"] = read_wall(unit_dir / "wall_seconds.txt") / 60.0
    return row


def violations(row):
    found = []
    if row["unrouted"]:
        found.append(f"{row['unrouted']} unrouted nets")
    if row["async_timed"] != row["async_pins"]:
        found.append(f"{row['async_pins'] - row['async_timed']} of {row['async_pins']} asynchronous pins "
                     "neither timed nor tied")
    if row["drc"]:
        found.append(f"{row['drc']} DRC violations")
    for corner in CORNERS:
        for key in CHECKS:
            if row[f"{key}_{corner}"] < 0:
                found.append(f"{key} slack {row[f'{key}_{corner}']:.2f} ps at {corner}, "
                             f"{row[f'{key}_failing_{corner}']} failing endpoints, "
                             f"total {row[f'{key}_tns_{corner}']:.1f} ps")
    if row["equivalence"] != "proved":
        found.append(f"equivalence {row['equivalence']}")
    return found


def print_table(header, rows, last_left=False):
    widths = [max(len(line[column]) for line in [header] + rows) for column in range(len(header))]
    for line in [header] + rows:
        if last_left:
            print("  ".join(text.rjust(width) for text, width in zip(line[:-1], widths)) + "  " + line[-1])
        else:
            print("  ".join(text.rjust(width) for text, width in zip(line, widths)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="folder of the unit runs")
    parser.add_argument("--units", required=True, help="units, separated by spaces")
    args = parser.parse_args()

    units = args.units.split()
    if not units:
        print("pnr summary: no units named")
        return 1

    header = ["unit", "ports", "cells", "macros", "unrouted", "DRC"]
    header += [f"{key} {corner}" for corner in CORNERS for key in CHECKS]
    header += ["equivalence", "wall min", "source"]
    timing_header = ["unit"]
    timing_header += [f"{key} {corner} {column}" for corner in CORNERS for key in CHECKS
                      for column in ("failing", "TNS")]
    timing_header += [f"clock {corner}" for corner in CORNERS]
    rows = []
    timing_rows = []
    problems = []
    for unit in units:
        print(f"pnr summary: reading {unit}", file=sys.stderr)
        try:
            row = summarize(args.dir / unit, unit)
        except ReportError as error:
            problems.append(f"{unit}: {error}")
            rows.append([unit] + ["-"] * (len(header) - 1))
            timing_rows.append([unit] + ["-"] * (len(timing_header) - 1))
            continue
        problems += [f"{unit}: {finding}" for finding in violations(row)]
        cells = [row["unit"], str(row["ports"]), str(row["cells"]), str(row["macros"]), str(row["unrouted"]),
                 str(row["drc"])]
        cells += [f"{row[f'{key}_{corner}']:.2f}" for corner in CORNERS for key in CHECKS]
        cells += [row["equivalence"], f"{row['wall_minutes']:.1f}", row["source"]]
        rows.append(cells)
        timing = [unit]
        for corner in CORNERS:
            for key in CHECKS:
                timing += [str(row[f"{key}_failing_{corner}"]), f"{row[f'{key}_tns_{corner}']:.1f}"]
        timing += ["{:.1f}/{:.1f}/{:.1f}".format(*row[f"insertion_{corner}"]) for corner in CORNERS]
        timing_rows.append(timing)

    print("Layout summary, slacks in ps, source: the commit each unit was laid out from")
    print_table(header, rows, last_left=True)
    print()
    print("Failing endpoints, total negative slack in ps, clock insertion in ps (min/mean/max)")
    print_table(timing_header, timing_rows)

    if problems:
        print("FAIL")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
