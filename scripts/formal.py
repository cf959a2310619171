#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/ and report every property."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

from pinned_failures import split_pins

PRINT_LOCK = threading.Lock()
LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?assert\b", re.MULTILINE)
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?cover\b", re.MULTILINE)
REACHED = re.compile(r"summary:\s+reached cover statement \S*?\.?(\w+) at \S+ step (\d+)")
CHECKER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?assert\s+property\b", re.MULTILINE)
FAILED = re.compile(r"failed assertion \S*?\.?(\w+) at ")

# A known issue of a proof is listed as formal:PROPERTY with a pin on its verdict. Only a
# counterexample or an unreached cover can be known; a time-out, an error or an undecided property
# fails whatever the list says.
KNOWN_PREFIX = "formal:"
PINNABLE = ("FAIL (counterexample)", "FAIL (unreached)")


def read_known_issues(path):
    """Pins of each property listed as formal:NAME, and the other names of the list."""
    issues = {}
    others = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if not fields[0].startswith(KNOWN_PREFIX):
            others.add(fields[0])
            continue
        pins, _reason = split_pins(fields[1] if len(fields) > 1 else "", f"{path}:{number}")
        issues[fields[0][len(KNOWN_PREFIX):]] = pins
    return issues, others


def known_problem(name, verdict, known, others):
    """None when a failed property is a known issue as listed, else why it is not."""
    if name not in known:
        if name in others:
            return f"listed without {KNOWN_PREFIX} and a pin"
        return "not listed"
    if not known[name]:
        return "listed without a pin"
    if verdict not in PINNABLE:
        return "a time-out, an error or an undecided result is never a known issue"
    if not any(pin.matches(verdict) for pin in known[name]):
        return "no pin matches the result"
    return None


def parse_sby(path):
    """Mode, depth, engine and the wrapper files of a job."""
    section = None
    job = {"mode": None, "depth": None, "engine": None, "files": [], "timeout": None}
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if section == "options":
            key, _, value = line.partition(" ")
            if key == "mode":
                job["mode"] = value.strip()
            elif key == "depth":
                job["depth"] = int(value)
            elif key == "timeout":
                job["timeout"] = int(value)
        elif section == "engines" and job["engine"] is None:
            job["engine"] = line
        elif section == "files":
            job["files"].append(line.split()[-1])
    if job["mode"] not in ("prove", "bmc", "cover") or job["engine"] is None:
        raise ValueError(f"{path}: needs a mode of prove, bmc or cover and an engine")
    if job["mode"] in ("bmc", "cover") and job["depth"] is None:
        raise ValueError(f"{path}: a bounded job states its depth")
    return job


def job_properties(sby_path, job):
    """Labelled assertions, or covers for a cover job, of the job's own files (those beside the .sby)."""
    pattern = COVER_LABEL if job["mode"] == "cover" else LABEL
    names = []
    for name in job["files"]:
        source = (sby_path.parent / name).resolve()
        if source.parent != sby_path.parent.resolve():
            continue
        names += pattern.findall(source.read_text())
    return names


def run_job(sby_path, out_dir, time_limit):
    work = out_dir / sby_path.stem
    if work.exists():
        shutil.rmtree(work)
    start = time.monotonic()
    with PRINT_LOCK:
        print(f"formal: start {sby_path.stem}", flush=True)
    process = subprocess.Popen(["sby", "-f", "-d", str(work.resolve()), sby_path.name],
                               cwd=sby_path.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=time_limit)
        timed_out = False
    except subprocess.TimeoutExpired:
        # End the solvers too: sby starts each engine in a process group of its own, but all of
        # them stay in the session started here
        for line in subprocess.run(["ps", "-eo", "pid=,sid="], capture_output=True,
                                   text=True).stdout.splitlines():
            pid, sid = (int(field) for field in line.split())
            if sid == process.pid:
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
        output, _ = process.communicate()
        timed_out = True
    seconds = time.monotonic() - start
    work.mkdir(parents=True, exist_ok=True)
    (out_dir / f"{sby_path.stem}.log").write_text(output)
    status_file = work / "status"
    if timed_out:
        status = "TIMEOUT"
    elif "DONE (PASS, rc=0)" in output and status_file.exists() and \
            status_file.read_text().split()[:1] == ["PASS"]:
        status = "PASS"
    elif "DONE (FAIL" in output:
        status = "FAIL"
    elif "DONE (TIMEOUT" in output:
        status = "TIMEOUT"
    elif "DONE (UNKNOWN" in output:
        status = "UNKNOWN"
    else:
        status = "ERROR"
    failed = set(FAILED.findall(output))
    reached = {name: int(step) for name, step in REACHED.findall(output)}
    with PRINT_LOCK:
        print(f"formal: done {sby_path.stem}: {status} ({seconds:.0f} s)", flush=True)
    return status, failed, reached, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, default=Path("formal"), help="folder of the jobs")
    parser.add_argument("--out", type=Path, default=Path("build/formal"), help="work and report folder")
    parser.add_argument("--checkers", type=Path, default=Path("rtl/checkers"),
                        help="folder of the bound checkers that must hold each property")
    parser.add_argument("--known", type=Path, required=True, help="known-issue list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="jobs run at once")
    parser.add_argument("--timeout", type=int, default=240, help="wall-clock limit of one job in seconds")
    parser.add_argument("--only", nargs="*", default=None, help="run only these jobs")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        sys.exit("formal: sby is not on PATH")
    try:
        known, others = read_known_issues(args.known)
    except ValueError as error:
        sys.exit(f"formal: {error}")
    sby_files = sorted(args.dir.glob("*/*.sby"))
    if args.only:
        sby_files = [path for path in sby_files if path.stem in args.only]
    if not sby_files:
        sys.exit(f"formal: no jobs in {args.dir}")

    jobs = {}
    for path in sby_files:
        job = parse_sby(path)
        job["properties"] = job_properties(path, job)
        if not job["properties"]:
            sys.exit(f"formal: {path} holds no labelled assertion")
        jobs[path] = job

    # Refuse a listed property that no job holds, whether or not --only runs that job
    every_property = set()
    for path in args.dir.glob("*/*.sby"):
        every_property.update(job_properties(path, parse_sby(path)))
    strays = sorted(name for name in known if name not in every_property)
    if strays:
        sys.exit(f"formal: {args.known} lists {', '.join(KNOWN_PREFIX + name for name in strays)}, "
                 "which no job holds")

    twins = set()
    for checker in sorted(args.checkers.glob("*.sv")):
        twins.update(CHECKER_LABEL.findall(checker.read_text()))

    args.out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {path: pool.submit(run_job, path, args.out, args.timeout) for path in sby_files}
        results = {path: future.result() for path, future in futures.items()}
    wall = time.monotonic() - start

    # Pass a property only on its job's PASS and with a checker twin. A failed job fails the property
    # that sby names and leaves the others undecided, which fails them too.
    rows = []
    bad = 0
    known_bad = 0
    for path, job in jobs.items():
        status, failed, reached, seconds = results[path]
        engine = job["engine"]
        for name in job["properties"]:
            if status in ("PASS", "FAIL") and job["mode"] == "cover":
                good = name in reached
                verdict = f"reached in step {reached[name]}" if good else "FAIL (unreached)"
            elif status == "PASS":
                verdict = "proved (unbounded)" if job["mode"] == "prove" else \
                    f"holds to depth {job['depth']} (bounded)"
                good = True
            elif status == "FAIL" and name in failed:
                verdict = "FAIL (counterexample)"
                good = False
            elif status == "FAIL":
                verdict = "FAIL (undecided, another property of the job failed)"
                good = False
            else:
                verdict = f"FAIL ({status.lower()})"
                good = False
            if good and job["mode"] != "cover" and name not in twins:
                verdict = "FAIL (no concurrent assertion of this label in the checkers)"
                good = False
            if not good:
                problem = known_problem(name, verdict, known, others)
                if problem is None:
                    verdict += ", known issue"
                    known_bad += 1
                else:
                    if problem != "not listed":
                        verdict += f", {problem}"
                    bad += 1
            rows.append((name, path.stem, engine, verdict, f"{seconds:.0f}"))

    widths = [max(len(row[column]) for row in rows + [("property", "job", "engine", "result", "s")])
              for column in range(5)]
    lines = []
    header = ("property", "job", "engine", "result", "s")
    for row in [header] + rows:
        lines.append("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
    passed = len(rows) - bad - known_bad
    lines.append(f"formal wall time {wall:.0f} s with {args.jobs} jobs at once")
    lines.append(f"formal: {passed} passed, {bad + known_bad} failed ({known_bad} known issues)")
    report = "\n".join(lines) + "\n"
    (args.out / "report.txt").write_text(report)
    print(report, end="")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
