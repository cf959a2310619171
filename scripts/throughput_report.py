#!/usr/bin/env python3
"""Collect the throughput runs of the four kernels into one report."""

import argparse
import re
import sys
from pathlib import Path

UOPS_TARGET = 4.0
SHARE_TARGET = 0.85

MEASURE = re.compile(
    r"^measure: kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) positions=\S+ "
    r"uops=(?P<uops>\d+) cycles=(?P<cycles>\d+) upc=\S+ decode=(?P<decode>\d+) "
    r"cache=(?P<cache>\d+) share=\S+$")
MISPREDICTS = re.compile(r"^mispredicts after the warm-up: (?P<text>.*)$")
TRAINING = re.compile(
    r"^training counters: kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) span=(?P<span>measured|run) "
    r"btb_drop=(?P<btb_drop>\d+) bimodal_drop=(?P<bimodal_drop>\d+) "
    r"tage_drop=(?P<tage1>\d+)/(?P<tage2>\d+)/(?P<tage3>\d+)/(?P<tage4>\d+) "
    r"itc_drop=(?P<itc_drop>\d+) btb_force=(?P<btb_force>\d+)$")
TRAINING_FIELDS = ("btb_drop", "bimodal_drop", "tage1", "tage2", "tage3", "tage4", "itc_drop", "btb_force")
TRAINING_HEADINGS = ("BTB", "bimodal", "tagged 1", "tagged 2", "tagged 3", "tagged 4", "ITC", "BTB forced")
DEGRADED_TARGET = 0.15
DEGRADED_RETIRED = "0101"
ECC_MEASURE = re.compile(
    r"^measure: ecc mode=(?P<mode>healthy|degraded) kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) "
    r"passes=(?P<passes>\d+) uops=(?P<uops>\d+) cycles=(?P<cycles>\d+) upc=\S+ retired=(?P<retired>\S+) "
    r"upsets=(?P<upsets>\d+)$")
UPSETS = re.compile(r"^upsets by array:(?P<text>.*)$")

# Cycle classes of the accounting probe, in the order the probe prints them
CLASSES = (
    ("full", "6 uops"),
    ("partial", "1 to 5 uops"),
    ("redirect_wait", "none, mispredict waits for the back end's redirect"),
    ("refill_backend", "none, refill after a back-end redirect"),
    ("refill_decoder", "none, refill after a decoder redirect"),
    ("override", "none, behind a P1 or P2 override"),
    ("decode_path", "none, waiting on the decode path"),
    ("path_switch", "none, at a path switch"),
    ("ftq_full", "none, behind a full FTQ"),
    ("cache_supply", "none, other micro-op cache supply gaps"),
    ("after_last", "none, after the last uop of the trace"),
    ("unattributed", "none, not attributed"),
)
EVENTS = ("uops", "backend_redirects", "decoder_redirects", "p1_overrides", "p2_overrides", "p2_after_p1",
          "p2_after_p1_guess_hit", "p2_after_p1_guess_miss", "ftq_full_stalls", "refill_backend_to_decode", "path_switch_to_decode")
ROUTES = ("cache", "cache_remainder", "miss", "other_start", "continuation_hit", "continuation_miss", "fault")
ACCOUNTING = {
    "classes": re.compile(r"^cycle classes: kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) (?P<fields>.*)$"),
    "events": re.compile(r"^cycle events: kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) (?P<fields>.*)$"),
    "routes": re.compile(r"^routed blocks: kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) (?P<fields>.*)$"),
}
ACCOUNTING_FIELDS = {
    "classes": ("cycles",) + tuple(name for name, _ in CLASSES) + ("tracking_errors",),
    "events": EVENTS,
    "routes": ROUTES,
}

# The same accounting over the measured passes of a healthy or degraded run, and its other events
ECC_LABEL = r"ecc mode=(?P<mode>healthy|degraded) kernel=(?P<kernel>\S+) commit_latency=(?P<latency>\d+) (?P<fields>.*)$"
ECC_ACCOUNTING = {
    "classes": re.compile(r"^cycle classes: " + ECC_LABEL),
    "events": re.compile(r"^cycle events: " + ECC_LABEL),
    "routes": re.compile(r"^routed blocks: " + ECC_LABEL),
    "window": re.compile(r"^window events: " + ECC_LABEL),
}
MISPREDICT_KINDS = ("branch", "branch_taken", "jump", "call", "indirect", "indirect_call", "return", "none")
WINDOW = ("decode", "cache", "btb_writes", "btb_drop", "btb_force") + tuple(f"mispredict_{kind}" for kind in MISPREDICT_KINDS)
ECC_FIELDS = dict(ACCOUNTING_FIELDS, window=WINDOW)


def parse_fields(text, names):
    """Fields NAME=VALUE of one line, or None when one is missing or not a number."""
    fields = dict(item.split("=", 1) for item in text.split() if "=" in item)
    if any(name not in fields or not fields[name].isdigit() for name in names):
        return None
    return {name: int(fields[name]) for name in names}


def accounting_fault(run, parts=ACCOUNTING):
    """Why the cycle accounting of a run is unusable, or None."""
    for part in parts:
        if part not in run:
            return f"no complete '{part}' accounting line"
    classes = run["classes"]
    if classes["cycles"] != run["cycles"]:
        return f"accounting covers {classes['cycles']} cycles, the measure line {run['cycles']}"
    total = sum(classes[name] for name, _ in CLASSES)
    if total != classes["cycles"]:
        return f"classes add up to {total}, not {classes['cycles']}"
    if classes["unattributed"] or classes["tracking_errors"]:
        return (f"{classes['unattributed']} cycles not attributed, "
                f"{classes['tracking_errors']} tracking errors in the probe")
    return None


def open_run(directory, name):
    """A run's name and verdict, and the lines of its log."""
    result = directory / f"{name}.result"
    log = directory / f"{name}.log"
    run = {"name": name, "verdict": result.read_text().strip() if result.exists() else "FAIL no result"}
    if not log.exists():
        run["verdict"] = "FAIL no log"
        return run, []
    return run, log.read_text(errors="replace").splitlines()


def measure_fault(run):
    """Why the measure line of a run is unusable, or None."""
    if "uops" not in run:
        return "no measure line in the log"
    if run["cycles"] == 0 or run["uops"] == 0:
        return "the measure line counts no uops or no cycles"
    return None


def read_run(directory, kernel, latency):
    """Figures of one run, or the reason they are missing."""
    run, lines = open_run(directory, f"{kernel}_commit{latency}")
    for line in lines:
        match = MEASURE.match(line)
        if match and match["kernel"] == kernel and int(match["latency"]) == latency:
            for key in ("uops", "cycles", "decode", "cache"):
                run[key] = int(match[key])
        match = TRAINING.match(line)
        if match and match["kernel"] == kernel and int(match["latency"]) == latency:
            run[f"training_{match['span']}"] = {field: int(match[field]) for field in TRAINING_FIELDS}
        match = MISPREDICTS.match(line)
        if match:
            run["mispredicts"] = match["text"]
        for part, pattern in ACCOUNTING.items():
            match = pattern.match(line)
            if match and match["kernel"] == kernel and int(match["latency"]) == latency:
                fields = parse_fields(match["fields"], ACCOUNTING_FIELDS[part])
                if fields is not None:
                    run[part] = fields

    if run["verdict"] != "PASS":
        return run
    if fault := measure_fault(run):
        run["verdict"] = f"FAIL {fault}"
    elif "mispredicts" not in run:
        run["verdict"] = "FAIL no mispredict line in the log"
    elif "training_measured" not in run or "training_run" not in run:
        run["verdict"] = "FAIL no training counter lines in the log"
    elif fault := accounting_fault(run):
        run["verdict"] = f"FAIL cycle accounting: {fault}"
    return run


def read_ecc_run(directory, kernel, mode, latency):
    """Figures of one healthy or degraded run, or the reason they are missing."""
    run, lines = open_run(directory, f"{kernel}_{mode}")
    for line in lines:
        match = ECC_MEASURE.match(line)
        if match and match["kernel"] == kernel and match["mode"] == mode and int(match["latency"]) == latency:
            for key in ("passes", "uops", "cycles", "upsets"):
                run[key] = int(match[key])
            run["retired"] = match["retired"]
        match = UPSETS.match(line)
        if match:
            run["arrays"] = match["text"].strip()
        for part, pattern in ECC_ACCOUNTING.items():
            match = pattern.match(line)
            if match and match["kernel"] == kernel and match["mode"] == mode and int(match["latency"]) == latency:
                fields = parse_fields(match["fields"], ECC_FIELDS[part])
                if fields is not None:
                    run[part] = fields

    if run["verdict"] != "PASS":
        return run
    if fault := measure_fault(run):
        run["verdict"] = f"FAIL {fault}"
    elif mode == "degraded" and run["retired"] != DEGRADED_RETIRED:
        run["verdict"] = f"FAIL RETIRE read back {run['retired']}, not {DEGRADED_RETIRED}"
    elif mode == "degraded" and run["upsets"] == 0:
        run["verdict"] = "FAIL no upset was injected"
    elif mode == "degraded" and "arrays" not in run:
        run["verdict"] = "FAIL no line of upsets by array in the log"
    elif fault := accounting_fault(run, ECC_ACCOUNTING):
        run["verdict"] = f"FAIL cycle accounting: {fault}"
    return run


def degraded_accounting(kernels, runs):
    """Cycle classes and events of the healthy and degraded run of each kernel, side by side."""
    lines = ["Cycle accounting of the healthy and degraded runs over their measured passes (cycles, events)"]
    heads = [f"{kernel[:9]} {mode[0]}" for kernel in kernels for mode in ("healthy", "degraded")]
    lines.append(f"{'class or event':52} " + " ".join(f"{head:>11}" for head in heads))
    rows = [(text, "classes", name) for name, text in CLASSES]
    rows.append(("measured cycles", "classes", "cycles"))
    rows += [(name, "events", name) for name in EVENTS]
    rows += [(name, "window", name) for name in WINDOW]
    for text, part, name in rows:
        lines.append(f"{text:52} " + " ".join(f"{run[part][name]:11}" for run in runs))
    lines.append("")
    lines.append("Columns: h healthy, d degraded. decode and cache count uops delivered from each path,")
    lines.append("btb_writes the BTB writes of the FTQ's training, btb_drop and btb_force its dropped and")
    lines.append("forced writes, and mispredict_KIND the back end's mispredict redirects by transfer kind")
    lines.append("(mispredict_branch_taken those of branches that were taken).")
    return lines


def degraded_section(directory, kernels, latency):
    """Lines of the degraded-throughput table and whether every run gave its figures."""
    lines = ["Degraded throughput (make throughput)", ""]
    lines.append("Each kernel is replayed for about 160,000 instructions, with a flush after each pass, at the")
    lines.append(f"fixed commit latency of {latency} cycles, once healthy and once with BTB ways 0 and 2 retired")
    lines.append("through RETIRE and one upset every 10,000 cycles, taken in turn across the eleven arrays.")
    lines.append("Each figure covers the passes after the first.")
    lines.append("")
    lines.append(f"{'kernel':12} {'healthy':>9} {'degraded':>9} {'ratio':>7} {'upsets':>7}  arrays")
    complete = True
    sums = {"healthy": [0, 0], "degraded": [0, 0]}
    runs = []
    for kernel in kernels:
        healthy = read_ecc_run(directory, kernel, "healthy", latency)
        degraded = read_ecc_run(directory, kernel, "degraded", latency)
        runs += [healthy, degraded]
        if healthy["verdict"] != "PASS" or degraded["verdict"] != "PASS":
            lines.append(f"{kernel:12} healthy {healthy['verdict']}, degraded {degraded['verdict']}")
            complete = False
            continue
        for mode, run in (("healthy", healthy), ("degraded", degraded)):
            sums[mode][0] += run["uops"]
            sums[mode][1] += run["cycles"]
        healthy_rate = rate(healthy["uops"], healthy["cycles"])
        degraded_rate = rate(degraded["uops"], degraded["cycles"])
        ratio = degraded_rate / healthy_rate if healthy_rate else 0.0
        lines.append(f"{kernel:12} {healthy_rate:9.3f} {degraded_rate:9.3f} {ratio:7.3f} {degraded['upsets']:7}  "
                     f"{degraded.get('arrays', '')}")
    lines.append("")
    if complete:
        healthy_rate = rate(*sums["healthy"])
        degraded_rate = rate(*sums["degraded"])
        ratio = degraded_rate / healthy_rate if healthy_rate else 0.0
        lines.insert(-1, f"{'all four':12} {healthy_rate:9.3f} {degraded_rate:9.3f} {ratio:7.3f}")
        worst = min(rate(run["uops"], run["cycles"]) / rate(other["uops"], other["cycles"])
                    for other, run in zip(runs[0::2], runs[1::2]))
        verdict = "met" if worst >= 1 - DEGRADED_TARGET else "missed"
        lines.append(f"Requirement of at most {DEGRADED_TARGET:.0%} below healthy, each kernel: {verdict} "
                     f"(worst kernel at {1 - worst:.1%} below, all four at {1 - ratio:.1%} below)")
        lines.append("")
        lines.extend(degraded_accounting(kernels, runs))
    else:
        lines.append("The degraded figures are missing, because a run failed or gave no figures")
    return lines, complete, [run for run in runs if run["verdict"] != "PASS"]


def rate(uops, cycles):
    return uops / cycles if cycles else 0.0


def share(cache, decode):
    return cache / (cache + decode) if cache + decode else 0.0


def verdict_word(value, target):
    return "met" if value >= target else "missed"


def accounting_table(kernels, runs, latency):
    """Cycle classes of each kernel and of the four together, at the fixed commit latency."""
    lines = [f"Cycle accounting at commit latency {latency}: every measured cycle by what rename took and why"]
    lines.append(f"{'class':52} " + " ".join(f"{kernel:>10}" for kernel in kernels) + f" {'all four':>10} {'share':>7}")
    usable = [run for run in runs if run["verdict"] == "PASS"]
    if len(usable) != len(runs):
        lines.append("  missing: a run failed, so the accounting of the four together is not given")
    totals = {name: sum(run["classes"][name] for run in usable) for name, _ in CLASSES}
    cycles = sum(run["classes"]["cycles"] for run in usable)

    def cell(run, name, part="classes"):
        return f"{run[part][name]:10}" if run["verdict"] == "PASS" else f"{'failed':>10}"

    for name, text in CLASSES:
        share_text = f"{totals[name] / cycles:7.1%}" if cycles else f"{'':>7}"
        lines.append(f"{text:52} " + " ".join(cell(run, name) for run in runs) + f" {totals[name]:10} {share_text}")
    lines.append(f"{'measured cycles':52} " + " ".join(cell(run, 'cycles') for run in runs) + f" {cycles:10}")
    lines.append("")
    lines.append("Events in the same cycles")
    for name in EVENTS:
        total = sum(run["events"][name] for run in usable)
        lines.append(f"{name:52} " + " ".join(cell(run, name, "events") for run in runs) + f" {total:10}")
    lines.append("")
    lines.append("A cycle with no correct-path uop at rename is charged, in this order, to the wait for a")
    lines.append("back-end redirect (a mispredicted branch already at rename), to the refill after a back-end")
    lines.append("or decoder redirect until the next correct-path uop, or to the end of the trace. Any other")
    lines.append("run of empty cycles is charged to the uop that ends it: a path switch when its path differs")
    lines.append("from the previous uop's, the decode path when it came from decode, and for the first uop of")
    lines.append("a block from the micro-op cache, an override or a full FTQ that the prediction pipeline met")
    lines.append("before it wrote that block. Wrong-path uops count as no uop.")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="folder of the runs")
    parser.add_argument("--kernels", required=True, help="kernel names, space separated")
    parser.add_argument("--latency", type=int, required=True, help="fixed commit latency of the main table")
    parser.add_argument("--sweep", required=True, help="commit latencies of the sweep, space separated")
    parser.add_argument("--degraded", action="store_true", help="add the healthy and degraded runs")
    args = parser.parse_args()

    kernels = args.kernels.split()
    latencies = sorted({args.latency, *(int(value) for value in args.sweep.split())})
    runs = {(kernel, latency): read_run(args.dir, kernel, latency) for kernel in kernels for latency in latencies}

    lines = ["Throughput of the four kernels (make throughput)", ""]
    lines.append("Back end: rename always ready, mispredict redirects 1 to 20 cycles after the wrong")
    lines.append("successor, no flushes. L1I latency 1 to 2 cycles and iTLB latency 1 cycle, both always")
    lines.append("ready. Each figure covers the committed path after a warm-up of the first quarter of the")
    lines.append("trace: committed uops over cycles, and deliver_regs_cache_count over both counters.")
    lines.append("")
    lines.append(f"Fixed commit latency: {args.latency} cycles")
    lines.append("")
    lines.append(f"{'kernel':12} {'uops':>8} {'cycles':>8} {'uops/cycle':>11} {'cache share':>12}")
    total_uops = total_cycles = total_decode = total_cache = 0
    complete = True
    for kernel in kernels:
        run = runs[(kernel, args.latency)]
        if run["verdict"] != "PASS":
            lines.append(f"{kernel:12} {run['verdict']}")
            complete = False
            continue
        total_uops += run["uops"]
        total_cycles += run["cycles"]
        total_decode += run["decode"]
        total_cache += run["cache"]
        lines.append(f"{kernel:12} {run['uops']:8} {run['cycles']:8} {rate(run['uops'], run['cycles']):11.3f} "
                     f"{share(run['cache'], run['decode']):12.3f}")
    if complete:
        together = rate(total_uops, total_cycles)
        together_share = share(total_cache, total_decode)
        lines.append(f"{'all four':12} {total_uops:8} {total_cycles:8} {together:11.3f} {together_share:12.3f}")
        lines.append("")
        lines.append(f"Target of {UOPS_TARGET:.1f} uops a cycle: {verdict_word(together, UOPS_TARGET)} "
                     f"({together:.3f})")
        lines.append(f"Target of {SHARE_TARGET:.0%} from the micro-op cache: "
                     f"{verdict_word(together_share, SHARE_TARGET)} ({together_share:.1%})")
    else:
        lines.append("")
        lines.append("The figures for all four are missing, because a run failed")

    lines.append("")
    lines.append(f"Commit-latency sweep: uops per cycle (cache share)")
    lines.append(f"{'latency':8} " + " ".join(f"{kernel:>15}" for kernel in kernels) + f" {'all four':>15}")
    for latency in latencies:
        cells = []
        sums = [0, 0, 0, 0]
        ok = True
        for kernel in kernels:
            run = runs[(kernel, latency)]
            if run["verdict"] != "PASS":
                cells.append(f"{'failed':>15}")
                ok = False
                continue
            sums = [sums[0] + run["uops"], sums[1] + run["cycles"], sums[2] + run["decode"], sums[3] + run["cache"]]
            cells.append(f"{rate(run['uops'], run['cycles']):7.3f} ({share(run['cache'], run['decode']):5.3f})")
        together = f"{rate(sums[0], sums[1]):7.3f} ({share(sums[3], sums[2]):5.3f})" if ok else "missing"
        lines.append(f"{latency:<8} " + " ".join(cells) + f" {together:>15}")

    lines.append("")
    lines.append("Mispredict redirects after the warm-up, by kind")
    for kernel in kernels:
        run = runs[(kernel, args.latency)]
        lines.append(f"  {kernel}: {run.get('mispredicts', 'missing')}")
    lines.append("")
    lines.append("FTQ training counters: writes dropped on a full queue, per array, and BTB writes taken with")
    lines.append("force_write. Each cell gives the rise after the warm-up and, in parentheses, since reset.")
    lines.append(f"{'kernel':12} {'latency':>7} " + " ".join(f"{heading:>12}" for heading in TRAINING_HEADINGS))
    for kernel in kernels:
        for latency in latencies:
            run = runs[(kernel, latency)]
            if run["verdict"] != "PASS":
                lines.append(f"{kernel:12} {latency:>7} {'failed':>12}")
                continue
            measured, whole = run["training_measured"], run["training_run"]
            lines.append(f"{kernel:12} {latency:>7} "
                         + " ".join(f"{f'{measured[field]} ({whole[field]})':>12}" for field in TRAINING_FIELDS))

    lines.append("")
    lines.extend(accounting_table(kernels, [runs[(kernel, args.latency)] for kernel in kernels], args.latency))
    lines.append("")
    lines.append("Rename cycles with no uop, by class, over the sweep (cycles)")
    short = [name for name, _ in CLASSES[2:-1]]
    lines.append(f"{'kernel':12} {'latency':>7} {'cycles':>8} " + " ".join(f"{name:>14}" for name in short))
    for kernel in kernels:
        for latency in latencies:
            run = runs[(kernel, latency)]
            if run["verdict"] != "PASS":
                lines.append(f"{kernel:12} {latency:>7} {'failed':>8}")
                continue
            lines.append(f"{kernel:12} {latency:>7} {run['classes']['cycles']:8} "
                         + " ".join(f"{run['classes'][name]:14}" for name in short))
    lines.append("")
    lines.append("Router decisions over the sweep (blocks)")
    lines.append(f"{'kernel':12} {'latency':>7} " + " ".join(f"{name:>17}" for name in ROUTES))
    for kernel in kernels:
        for latency in latencies:
            run = runs[(kernel, latency)]
            if run["verdict"] != "PASS":
                lines.append(f"{kernel:12} {latency:>7} {'failed':>17}")
                continue
            lines.append(f"{kernel:12} {latency:>7} " + " ".join(f"{run['routes'][name]:17}" for name in ROUTES))

    failed = [run for run in runs.values() if run["verdict"] != "PASS"]
    total = len(runs)
    if args.degraded:
        degraded_lines, degraded_complete, degraded_failed = degraded_section(args.dir, kernels, args.latency)
        lines.append("")
        lines.extend(degraded_lines)
        complete = complete and degraded_complete
        failed += degraded_failed
        total += 2 * len(kernels)
    lines.append("")
    lines.append(f"Runs: {total - len(failed)} passed, {len(failed)} failed")
    lines.extend(f"  {run['name']}: {run['verdict']}" for run in failed)
    print("\n".join(lines))
    return 1 if failed or not complete else 0


if __name__ == "__main__":
    sys.exit(main())
