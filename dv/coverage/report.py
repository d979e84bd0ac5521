#!/usr/bin/env python3
# Coverage figures per unit from Verilator coverage files, and the model's cover counts from the logs

import glob
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "mutants"))
from mutants import unit_of  # noqa: E402

KNOWN_ISSUES = "doc/known_issues.rst"

# COVER POINTS OF THE TEST PLAN
# Each passing top-level run leaves the counts that it printed (dv/coverage/points.py)
sys.path.insert(0, os.path.dirname(__file__))
import points  # noqa: E402


def read_points(path):
    """(kind, file, line, column, comment, count) of every point of one coverage file"""
    points = []
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            page = fields.get("page", "")
            kind = page.split("/")[0]
            points.append((kind, fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                           fields.get("o", ""), fields.get("S", ""), int(count)))
    return points


def is_known(name, params):
    """A failing run listed in the known issues' "Failing tests" section, as the regression runner
    reads it: a line that names builds (PARAMS=set) or simulators (SIM=name) covers only those. A
    line that names seeds (SEED=n) or error kinds (ERRORS=kind) covers no coverage run, since only
    the regression runner reads a run's seed and error summary"""
    if not os.path.exists(KNOWN_ISSUES):
        return False
    with open(KNOWN_ISSUES) as handle:
        lines = handle.read().split("\n")
    section = ""
    for index, raw in enumerate(lines):
        if index + 1 < len(lines) and raw and re.fullmatch(r"-{3,}", lines[index + 1]):
            section = raw
            continue
        if section != "Failing tests" or not raw.startswith(f"- ``{name}``"):
            continue
        if "PARAMS=" in raw and not re.search(rf"PARAMS={params}\b", raw):
            continue
        if "SIM=" in raw and not re.search(r"SIM=verilator\b", raw):
            continue
        if "SEED=" in raw or "ERRORS=" in raw:
            continue
        return True
    return False


def exclusions(path):
    """(pattern, reason) of every coverage_off line of the configuration, the reason being the
    comment lines above it"""
    rows = []
    reason = []
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
            elif line.startswith("coverage_off"):
                match = re.search(r'-file "([^"]+)"', line)
                rows.append((match.group(1) if match else line, " ".join(reason)))
                reason = []
            else:
                reason = []
    return rows


def main():
    out = sys.argv[1]
    need = float(sys.argv[2])
    failed = False

    # RUNS
    runs = []
    with open(os.path.join(out, "runs.txt")) as handle:
        for raw in handle:
            tag, rc, secs, name, params = raw.split()
            runs.append((tag, int(rc), int(secs), name, params))
    print(f"coverage: {len(runs)} runs")
    for tag, rc, secs, name, params in sorted(runs):
        dat = os.path.join(out, "dat", tag + ".dat")
        if rc == 0 and os.path.exists(dat):
            state = "pass"
        elif is_known(name, params):
            state = f"FAIL {rc} (listed known issue)"
        else:
            state = f"FAIL {rc}"
            failed = True
        if not os.path.exists(dat):
            state += ", no coverage file"
            failed = True
        print(f"  {tag:<34} {state:<28} {secs:5d} s")

    print("coverage: excluded from the figures")
    for pattern, reason in exclusions(os.path.join(os.path.dirname(__file__), "bnh_cov.vlt")):
        print(f"  {pattern:<24} {reason}")

    # POINTS, MERGED OVER RUNS, BUILDS AND INSTANCES
    # A point is hit when any instance in any run reached it.
    hits = {}
    spans = {}
    for path in glob.glob(os.path.join(out, "dat", "*.dat")):
        for kind, fname, line, column, comment, span, count in read_points(path):
            if not fname.startswith("rtl/"):
                continue
            key = (kind, fname, line, column, comment)
            hits[key] = hits.get(key, 0) + count
            spans[key] = span
    if not hits:
        print("coverage: FAILED, no RTL coverage points were read")
        return 1

    # Lines: every source line of a statement block, hit when a block holding it was reached
    line_hit = {}
    for (kind, fname, line, _column, _comment), count in hits.items():
        if kind != "v_line":
            continue
        span = spans[(kind, fname, line, _column, _comment)]
        numbers = set()
        for part in span.split(","):
            if "-" in part:
                first, last = part.split("-")
                numbers.update(range(int(first), int(last) + 1))
            elif part:
                numbers.add(int(part))
        if not numbers:
            numbers.add(line)
        for number in numbers:
            line_hit[(fname, number)] = line_hit.get((fname, number), False) or count > 0

    units = {}

    def add(unit, slot, hit):
        entry = units.setdefault(unit, [0, 0, 0, 0])
        entry[slot] += 1
        entry[slot + 1] += 1 if hit else 0

    missed = {}
    for (fname, number), hit in line_hit.items():
        add(unit_of(fname), 0, hit)
        if not hit:
            missed.setdefault(fname, []).append(number)
    for (kind, fname, line, _column, _comment), count in hits.items():
        if kind == "v_branch":
            add(unit_of(fname), 2, count > 0)

    print("coverage: per unit (lines hit/lines, branches hit/branches)")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lines, lines_hit, branches, branches_hit = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        line_pct = 100.0 * lines_hit / lines if lines else 100.0
        branch_pct = 100.0 * branches_hit / branches if branches else 100.0
        print(f"  {unit:<10} lines {lines_hit:6d}/{lines:<6d} {line_pct:5.1f} %   "
              f"branches {branches_hit:6d}/{branches:<6d} {branch_pct:5.1f} %")
    if total[0] == 0 or total[2] == 0:
        print("coverage: FAILED, no line or no branch points of the RTL were read")
        return 1
    line_pct = 100.0 * total[1] / total[0]
    branch_pct = 100.0 * total[3] / total[2]
    print(f"  {'all':<10} lines {total[1]:6d}/{total[0]:<6d} {line_pct:5.1f} %   "
          f"branches {total[3]:6d}/{total[2]:<6d} {branch_pct:5.1f} %")

    with open(os.path.join(out, "missed_lines.txt"), "w") as handle:
        for fname in sorted(missed):
            handle.write(f"{fname}: {' '.join(str(n) for n in sorted(missed[fname]))}\n")
    print(f"coverage: lines not reached are listed in {out}/missed_lines.txt")

    # COVER POINTS
    # A passing top-level run without its cover report fails the target. The points are merged
    # with the regression's by points.py merge.
    listed = []
    for tag, rc, _secs, _name, _params in sorted(runs):
        if tag.startswith("irs_d") or rc != 0:
            continue
        missing = points.write_report(os.path.join(out, "log", tag + ".log"), os.path.join(out, tag + ".cover"))
        if missing:
            print(f"coverage: FAILED, {tag} does not report {len(missing)} cover points, the first \"{missing[0]}\"")
            failed = True
        else:
            listed.append(tag)
    with open(os.path.join(out, points.RUNS), "w") as handle:
        handle.write("".join(tag + "\n" for tag in listed))
    if not listed:
        print("coverage: FAILED, no run reported its cover points")
        failed = True
    points.merge([out], need_all=False)

    if line_pct < need or branch_pct < need:
        print(f"coverage: FAILED, lines {line_pct:.1f} % and branches {branch_pct:.1f} % against {need:.0f} %")
        failed = True
    print("coverage: FAILED" if failed else "coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
