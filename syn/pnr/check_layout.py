#!/usr/bin/env python3
"""Reads the reports of one layout and fails on a miss or on anything missing."""
import argparse
import fcntl
import json
import re
import sys
from pathlib import Path


def fail(problems, text):
    problems.append(text)


def read_metric(path, key, problems):
    try:
        value = json.loads(path.read_text())[key]
    except (OSError, ValueError, KeyError):
        fail(problems, f"{path.name}: no {key}")
        return None
    return value


def unrouted_nets(def_path, problems):
    """Nets with two or more connections and no routed wire."""
    try:
        text = def_path.read_text()
    except OSError:
        fail(problems, f"{def_path.name} is missing")
        return None
    section = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if not section:
        fail(problems, f"{def_path.name}: no NETS section")
        return None
    unrouted = []
    for entry in section.group(1).split(";"):
        name = re.match(r"\s*-\s+(\S+)", entry)
        if not name:
            continue
        connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", entry.split("+")[0]))
        if connections >= 2 and "ROUTED" not in entry:
            unrouted.append(name.group(1))
    return unrouted


def hold_buffers(log_dir, problems):
    """Hold buffers that every repair of the flow inserted, from its logs."""
    logs = sorted(log_dir.glob("*.log"))
    if not (log_dir / "4_1_cts.log").is_file():
        fail(problems, "4_1_cts.log is missing")
        return None
    total = 0
    for log in logs:
        for count in re.findall(r"Inserted (\d+) hold buffers", log.read_text(errors="replace")):
            total += int(count)
    return total


def corner_slacks(log_path, problems):
    """Worst slack and total negative slack, setup then hold."""
    try:
        text = log_path.read_text()
    except OSError:
        fail(problems, f"{log_path.name} is missing")
        return None
    figures = {}
    for check, kind in (("setup", "max"), ("hold", "min")):
        worst = re.search(rf"^worst slack {kind} (\S+)", text, re.M)
        total = re.search(rf"^tns {kind} (\S+)", text, re.M)
        if not worst or not total:
            fail(problems, f"{log_path.name}: no {check} slack")
            return None
        figures[check] = (float(worst.group(1)), float(total.group(1)))
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--flow", required=True, help="the flow's work folder of this layout")
    parser.add_argument("--design", required=True)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--equivalence", required=True, help="folder of the equivalence check")
    parser.add_argument("--summary", required=True, help="table to which a row is added")
    args = parser.parse_args()

    flow = Path(args.flow)
    results = flow / "results/asap7" / args.design / "base"
    reports = flow / "reports/asap7" / args.design / "base"
    logs = flow / "logs/asap7" / args.design / "base"
    problems = []

    for name in ("6_final.v", "6_final.def", "6_final.spef", "6_final.gds"):
        if not (results / name).is_file():
            fail(problems, f"{name} is missing")

    # ROUTING
    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors", problems)
    if drc is None:
        drc = "?"
    elif drc != 0:
        fail(problems, f"{drc} router DRC violations")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(problems, "5_route_drc.rpt is missing")
    elif drc_report.read_text().strip():
        fail(problems, "5_route_drc.rpt lists violations")
    unrouted = unrouted_nets(results / "6_final.def", problems)
    if unrouted:
        fail(problems, f"{len(unrouted)} nets not routed, such as {unrouted[0]}")

    cells = read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell", problems)
    macros = read_metric(logs / "6_report.json", "finish__design__instance__count__macros", problems)

    # TIMING
    row = [args.name, args.params or "-", f"{cells}+{macros}"]
    for corner in ("WC", "BC"):
        slacks = corner_slacks(flow / f"sta_{corner}.log", problems)
        if slacks is None:
            row += ["?"] * 4
            continue
        for check in ("setup", "hold"):
            worst, total = slacks[check]
            row += [f"{worst:.1f}", f"{total:.1f}"]
            if worst < 0 or total < 0:
                fail(problems, f"{check} slack {worst:.1f} ps (TNS {total:.1f}) at {corner}")
    row += [str(drc), str(len(unrouted)) if unrouted is not None else "?"]
    buffers = hold_buffers(logs, problems)
    row.append(str(buffers) if buffers is not None else "?")

    # EQUIVALENCE
    try:
        exit_code = int((Path(args.equivalence) / "exit_code").read_text())
    except (OSError, ValueError):
        exit_code = None
        fail(problems, "no result of the equivalence check")
    if exit_code is not None and exit_code != 0:
        fail(problems, f"equivalence check ended with exit {exit_code}")
    row += ["pass" if exit_code == 0 else f"exit {exit_code}", str(args.seconds)]
    row.append("PASS" if not problems else "FAIL")

    # A new run of a unit replaces its row; layouts run side by side
    summary = Path(args.summary)
    with open(f"{summary}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        rows = summary.read_text().splitlines() if summary.is_file() else []
        rows = [line for line in rows if line.split("\t")[0] != args.name]
        summary.write_text("".join(line + "\n" for line in rows + ["\t".join(row)]))
    for problem in problems:
        print(f"layout {args.name}: {problem}")
    print(f"layout {args.name}: {row[-1]} ({' '.join(row[2:-1])})")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
