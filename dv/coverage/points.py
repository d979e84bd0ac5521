#!/usr/bin/env python3
# Cover points of the test plan: per-run reports from the logs, and their merge over the regression,
# the coverage runs and the proofs
#
#   points.py report LOG OUT     write the counts of one passing run (fails when a point is missing)
#   points.py formal DIR         write the report of each proof cover task of FORMAL_POINTS from its
#                                SymbiYosys log under DIR, and DIR/cover_runs.txt naming them; fails
#                                on a missing, stale or unparsed log, a task that did not pass, or a
#                                cover statement not reached
#   points.py merge DIR ...      every point over the runs that DIR/cover_runs.txt lists; fails on a
#                                missing list or report, or a point that no run hit
#   --report                     only tells which points these runs hit (a missing report still fails)
#   --list NAME                  reads DIR/NAME instead of DIR/cover_runs.txt
#
# A run prints "cover point NAME: COUNT" for every point it counts: the testbench at the end of each
# top-level test (the HARQ points only where the test runs the HARQ model), and a bound checker for
# a point of the design (dv/coverage/notes.rst, "Cover points").

import os
import re
import sys

# Model points, in the order of the test plan; "max" takes the largest count of any run, the rest
# are summed
MODEL_POINTS = [
    ("fragments sent new", "sum"),
    ("fragments resent", "sum"),
    ("SKIPs", "sum"),
    ("ACK sections checked", "sum"),
    ("surely received fragments checked", "sum"),
    ("resend duties checked", "sum"),
    ("ACK sections of form ALL", "sum"),
    ("ACK sections of form BITMAP", "sum"),
    ("ACK sections of form RANGES", "sum"),
    ("most ranges in one ACK section", "max"),
    ("ACK bursts lost whole", "sum"),
    ("missing seqs on both sides of the wrap", "sum"),
    ("SKIPs sent across the wrap", "sum"),
    ("ACK base across the wrap", "sum"),
    ("new mode in a header with one copy spoilt", "sum"),
    ("new mode in a header with both copies spoilt", "sum"),
    ("new request in a header with one copy spoilt", "sum"),
    ("new request in a header with both copies spoilt", "sum"),
    ("fragments spanning into a destroyed block", "sum"),
    ("receive capacity used up behind a hole", "sum"),
    ("SKIP of such a hole", "sum"),
    ("new fragments of its class after that SKIP", "sum"),
    ("SKIPs resent", "sum"),
    ("resends carried over for lack of room", "sum"),
]

# HARQ model points, printed only by the tests that run the HARQ model (those print "HARQ
# fragments held"); such a run must print each of them, and the merge needs each hit
HARQ_MODEL_POINTS = [
    ("HARQ copy of a held seq dropped as a duplicate", "sum"),
    ("HARQ SKIP meeting a held record before its verdict", "sum"),
]
HARQ_RUN = "HARQ fragments held"

# HARQ points of the test plan, printed by every top-level test from the air and the receiver's
# counters, summed
HARQ_POINTS = [
    ("HARQ suspect codewords recovered", "sum"),
    ("HARQ held fragments released after a failed combine", "sum"),
    ("HARQ kept store full, failed codewords not kept", "sum"),
    ("HARQ held queue full for a burst", "sum"),
    ("HARQ request sections failed", "sum"),
    ("HARQ IR entries rejected by the receiver", "sum"),
]

# Design points, printed by bound checkers, summed over instances and runs
DESIGN_POINTS = [
    "ACK builder's bitmap read meets a receive-side access",
]

# Design points that a proof's cover task reaches: the task's folder under build/formal and the
# cover statements of its harness. The count is the number of statements reached, and only a task
# that passed, with every statement reached, reports one.
FORMAL_POINTS = [
    ("ACK builder's bitmap read meets a receive-side access", "rxchk_bitmap_cover", "bnh_rxchk_bitmap_fv",
     ["read_refused", "read_refused_while_written", "read_forwarded"]),
]
FORMAL_STARTED = "started"

POINTS = MODEL_POINTS + HARQ_MODEL_POINTS + HARQ_POINTS + [(name, "sum") for name in DESIGN_POINTS]
HARQ_NAMES = {name for name, _how in HARQ_MODEL_POINTS}
HOW = dict(POINTS)
LINE = re.compile(r"^(?:\[\d+\] )?cover point (.+): (\d+)\s*$")
RUNS = "cover_runs.txt"


def read_log(path):
    """Counts of every point a log prints, summed over its instances ("max" points: the largest)"""
    counts = {}
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = LINE.match(raw)
            if not match:
                continue
            name, count = match.group(1), int(match.group(2))
            if name in counts and HOW.get(name) == "max":
                counts[name] = max(counts[name], count)
            else:
                counts[name] = counts.get(name, 0) + count
    return counts


def write_report(log, out):
    """Report of one run; returns the points of the list that the log does not print"""
    counts = read_log(log)
    harq_run = HARQ_RUN in counts
    missing = [name for name, _how in POINTS if name not in counts and (harq_run or name not in HARQ_NAMES)]
    if missing:
        if os.path.exists(out):
            os.remove(out)
        return missing
    with open(out, "w") as handle:
        order = [name for name, _how in POINTS if name in counts] + sorted(n for n in counts if n not in HOW)
        for name in order:
            handle.write(f"{counts[name]}\t{name}\n")
    return []


def read_report(path):
    counts = {}
    with open(path) as handle:
        for raw in handle:
            count, name = raw.rstrip("\n").split("\t", 1)
            counts[name] = int(count)
    return counts


def write_formal(folder):
    """Reports of the proof cover tasks; returns 1 when any task has no trustworthy result"""
    failed = False
    listing = os.path.join(folder, RUNS)
    if os.path.exists(listing):
        os.remove(listing)
    stamp = os.path.join(folder, FORMAL_STARTED)
    started = os.path.getmtime(stamp) if os.path.exists(stamp) else None
    tags = []
    for name, task, module, statements in FORMAL_POINTS:
        report = os.path.join(folder, task + ".cover")
        if os.path.exists(report):
            os.remove(report)
        log = os.path.join(folder, task, "logfile.txt")
        if not os.path.exists(log):
            print(f"cover points: FAILED, {log} is missing (the task did not run)")
            failed = True
            continue
        if started is None or os.path.getmtime(log) < started:
            print(f"cover points: FAILED, {log} is older than this run of the proofs")
            failed = True
            continue
        result = None
        reached = set()
        done = re.compile(r"\] DONE \((\w+), rc=(\d+)\)")
        hit = re.compile(r"\] summary: +reached cover statement " + re.escape(module) + r"\.(\w+) at ")
        with open(log, errors="replace") as handle:
            for raw in handle:
                match = done.search(raw)
                if match:
                    result = (match.group(1), int(match.group(2)))
                match = hit.search(raw)
                if match:
                    reached.add(match.group(1))
        if result is None:
            print(f"cover points: FAILED, no result in {log}")
            failed = True
            continue
        if result != ("PASS", 0):
            print(f"cover points: FAILED, {task} ended {result[0]} (rc {result[1]})")
            failed = True
            continue
        missing = [s for s in statements if s not in reached]
        if missing:
            print(f"cover points: FAILED, {task} did not reach {', '.join(missing)}")
            failed = True
            continue
        with open(report, "w") as handle:
            handle.write(f"{len(statements)}\t{name}\n")
        tags.append(task)
        print(f"cover points: {task} reached {len(statements)} cover statements of \"{name}\"")
    if failed:
        return 1
    with open(listing, "w") as handle:
        handle.write("".join(tag + "\n" for tag in tags))
    return 0


def merge(folders, list_name=RUNS, need_all=True):
    """Table of every point over the listed runs of each folder; returns 1 on a missing list or
    report, or on a point not hit when need_all is set"""
    failed = False
    total = {name: 0 for name, _how in POINTS}
    hit_by = {name: [] for name, _how in POINTS}
    extra = {}
    runs = 0
    for folder in folders:
        listing = os.path.join(folder, list_name)
        if not os.path.exists(listing):
            print(f"cover points: FAILED, {listing} is missing (no complete run of that step)")
            failed = True
            continue
        with open(listing) as handle:
            tags = [line.strip() for line in handle if line.strip()]
        if not tags and need_all:
            print(f"cover points: FAILED, {listing} lists no run")
            failed = True
        for tag in tags:
            report = os.path.join(folder, tag + ".cover")
            if not os.path.exists(report):
                print(f"cover points: FAILED, the report {report} is missing")
                failed = True
                continue
            runs += 1
            where = f"{os.path.basename(os.path.normpath(folder))}/{tag}"
            for name, count in read_report(report).items():
                if name not in HOW:
                    extra[name] = extra.get(name, 0) + count
                    continue
                total[name] = max(total[name], count) if HOW[name] == "max" else total[name] + count
                if count > 0:
                    hit_by[name].append(where)
    print(f"cover points: {len(POINTS)} of the test plan over {runs} runs ({', '.join(folders)})")
    for name, _how in POINTS:
        runs_hit = hit_by[name]
        shown = ", ".join(runs_hit[:3]) + (f" and {len(runs_hit) - 3} more" if len(runs_hit) > 3 else "")
        state = "hit" if total[name] > 0 else ("NOT HIT" if need_all else "not hit")
        print(f"  {name:<50} {total[name]:10d}  {state:<7}  {shown}")
    for name, count in sorted(extra.items()):
        print(f"  {name:<50} {count:10d}  (printed by a run, not in the list of dv/coverage/points.py)")
    unhit = sum(1 for name, _how in POINTS if total[name] == 0)
    if not need_all:
        print(f"cover points: {len(POINTS) - unhit} of {len(POINTS)} hit by these runs")
    elif unhit:
        print(f"cover points: FAILED, {unhit} not hit")
        failed = True
    if need_all or failed:
        print("cover points: FAILED" if failed else "cover points: every point hit")
    return 1 if failed else 0


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "report":
        missing = write_report(sys.argv[2], sys.argv[3])
        if missing:
            print(f"cover points: {sys.argv[2]} does not report {len(missing)} points, the first "
                  f"\"{missing[0]}\"")
            return 1
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "formal":
        return write_formal(sys.argv[2])
    if len(sys.argv) >= 3 and sys.argv[1] == "merge":
        args = sys.argv[2:]
        need_all = "--report" not in args
        args = [a for a in args if a != "--report"]
        list_name = RUNS
        if "--list" in args:
            at = args.index("--list")
            list_name = args[at + 1]
            del args[at:at + 2]
        if args:
            return merge(args, list_name, need_all)
    print("usage: points.py report LOG OUT | formal DIR | merge DIR ...", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
