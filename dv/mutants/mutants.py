#!/usr/bin/env python3
# Candidate lines, fault operators and the table of the mutant draw (deliberate test bugs, applied to copies)

import fnmatch
import hashlib
import os
import re
import sys

TABLE = os.environ.get("MUTANTS_TABLE", "dv/mutants/mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

# UNITS: file lists and the files outside them
UNIT_LISTS = ["irs", "hdr", "ingress", "txbuf", "burst", "rxack", "reorder", "harq"]
EXTRA_FILES = {"rtl/bnh_csr_apb.sv": "csr", "rtl/bnh_csr.sv": "csr", "rtl/bnh_top.sv": "top"}
EXCLUDED = re.compile(r"(_chk\.sv$|/bnh_pkg\.sv$|/bnh_ram_|/bnh_sync_|/bnh_rst_sync|/models/)")


def unit_of(path):
    """Unit of one RTL file inside its file list"""
    name = os.path.basename(path)
    if path in EXTRA_FILES:
        return EXTRA_FILES[path]
    if name == "bnh_la.sv":
        return "la"
    if name.startswith("bnh_harq_rx_req"):
        return "harq_rx_req"
    if name.startswith("bnh_harq_"):
        return "harq_" + name[len("bnh_harq_"):].split("_")[0].split(".")[0]
    if name.startswith(("bnh_rxchk",)):
        return "rxchk"
    if name.startswith("bnh_ack"):
        return "ack"
    if name in ("bnh_irs_enc.sv", "bnh_rs_enc_lane.sv"):
        return "irs_enc"
    if name.startswith(("bnh_irs_dec", "bnh_rs_")):
        return "irs_dec"
    if name.startswith(("bnh_hdr", "bnh_golay")):
        return "hdr"
    if name == "bnh_crc32.sv":
        return "burst"
    return name[len("bnh_"):].split("_")[0].split(".")[0]


def unit_files():
    """(unit, file) for every synthesizable RTL file of the units, in list order"""
    out = []
    seen = set()
    for lst in UNIT_LISTS:
        with open(f"rtl/{lst}.f") as handle:
            for raw in handle:
                path = raw.strip()
                if not path.endswith(".sv") or EXCLUDED.search(path) or path in seen:
                    continue
                seen.add(path)
                out.append((unit_of(path), path))
    for path in EXTRA_FILES:
        out.append((unit_of(path), path))
    return out


# TEST EXPECTED TO CATCH A FAULT, BY FILE
TESTS = {
    "bnh_ingress_sched.sv": "sched",
    "bnh_txbuf_scan.sv": "ack_loss",
    "bnh_txbuf_walk.sv": "ack_loss",
    "bnh_txbuf_rtx.sv": "ack_loss",
    "bnh_burst_fsm.sv": "ack_loss",
    "bnh_ack_expand.sv": "ack_loss",
    "bnh_ack_parse.sv": "ack_loss",
    "bnh_ack_build.sv": "ack_loss",
    "bnh_ack_ranges.sv": "ack_loss",
    "bnh_reorder_egress.sv": "egress_stall",
    "bnh_la.sv": "adapt_step",
}
UNIT_TESTS = {
    "irs_enc": "irs_d16",
    "irs_dec": "irs_d16",
    "hdr": "hdr_corrupt",
    "rxchk": "ber",
    "csr": "regs",
    "harq_tx": "harq_tx",
    "harq_kept": "harq_kept",
    "harq_replay": "harq_replay",
    "harq_patch": "harq_patch",
    "harq_crc": "harq_crc",
    "harq_rx_req": "harq_rx_req",
    "harq_rx": "harq_rx",
}


def test_for(unit, path, code):
    if unit.startswith("harq_"):
        return UNIT_TESTS[unit]
    if unit not in ("irs_enc", "irs_dec") and re.search(r"\black_lat|\blat_", code):
        return "ack_latency"
    if unit not in ("irs_enc", "irs_dec") and re.search(r"expir|lifetime", code):
        return "expiry"
    return TESTS.get(os.path.basename(path), UNIT_TESTS.get(unit, "smoke"))


# FAULT OPERATORS, fixed list: name, pattern, replacement (first match on the line)
IDENT = r"[A-Za-z_][A-Za-z0-9_]*"
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("land_to_lor", r" && ", " || "),
    ("lor_to_land", r" \|\| ", " && "),
    ("and_to_or", r" & ", " | "),
    ("or_to_and", r" \| ", " & "),
    ("xor_to_or", r" \^ ", " | "),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("drop_invert", r"~(?=[A-Za-z_(])", ""),
    ("inc_to_dec", r"\+ (?=(?:\d+'[bdh])?1\b)", "- "),
    ("dec_to_inc", r"- (?=(?:\d+'[bdh])?1\b)", "+ "),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("shl_to_shr", r" << ", " >> "),
    ("shr_to_shl", r" >> ", " << "),
    ("index_plus_one", r"\[(" + r"[a-z][a-z0-9_]*" + r")\]", r"[\1 + 1]"),
    ("negate_condition", None, None),
]
OPERATOR_NAMES = [name for name, _, _ in OPERATORS]

SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|localparam|parameter|typedef|import|module|endmodule|input|output|inout|"
    r"for\s*\(|genvar|function|endfunction|task|package|`|\$|assert|assume|cover|bind|"
    r"\.[A-Za-z_]|[A-Z][A-Z0-9_]*\s*=)"
)
RESET = re.compile(r"\b(rst_n|presetn|rst_in_n)\b")
CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "en", "enable", "cnt", "count", "ptr", "first", "last", "start", "done",
    "busy", "full", "empty", "req", "grant", "sel", "timer", "credit", "take", "stall", "hold", "load",
    "flush", "expired", "expire", "timeout", "tries", "idle", "pend", "pending", "push", "pop", "fire",
    "idx", "head", "tail", "level", "deficit", "turn", "wait", "phase", "mode", "kind", "type", "free",
    "need", "produce", "ended", "end", "feed", "merge", "coded", "accept", "step", "state",
}
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b")
LHS = re.compile(r"^\s*(?:assign\s+)?(" + IDENT + r")(?:\s*\[[^\]]*\])*(?:\.[A-Za-z0-9_.]+)?\s*(?:<=|=)(?!=)")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def balanced_if(code):
    """Span of the condition of an if whose parentheses close on the line"""
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    depth = 0
    for pos in range(match.end() - 1, len(code)):
        if code[pos] == "(":
            depth += 1
        elif code[pos] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), pos
    return None


def mutate(code, name):
    """Mutated code for one operator, or None when it does not apply"""
    if name == "negate_condition":
        span = balanced_if(code)
        if span is None:
            return None
        start, end = span
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    _, pattern, replacement = OPERATORS[OPERATOR_NAMES.index(name)]
    begin = 0
    if name == "index_plus_one" and not CONDITION.search(code):
        # Reads only: an index on the right of the assignment
        assignment = re.search(r" (<=|=) ", code)
        begin = assignment.end() if assignment else 0
    match = re.compile(pattern).search(code, begin)
    if match is None:
        return None
    return code[: match.start()] + match.expand(replacement) + code[match.end() :]


DECL = re.compile(
    r"^\s*(?:input|output|inout)?\s*(logic|wire|bit|" + IDENT + r"_e|" + IDENT + r"_t)\s*(\[[^;]*?\]\s*)?"
    r"(" + IDENT + r"(?:\s*,\s*" + IDENT + r")*)\s*[,;)]?\s*(?://.*)?$"
)


def declared_kinds(lines):
    """Kind of every name declared in a file: bit, vector, enum (state) or struct"""
    kinds = {}
    for text in lines:
        match = DECL.match(text)
        if not match:
            continue
        base, packed, names = match.groups()
        if base.endswith("_e"):
            kind = "enum"
        elif base.endswith("_t"):
            kind = "struct"
        else:
            kind = "vector" if packed else "bit"
        for name in re.split(r"\s*,\s*", names):
            kinds[name] = kind
    return kinds


def statement_start(lines, index):
    """First line of the statement that line index continues"""
    start = index
    while start > 0 and index - start < 8:
        previous = code_part(lines[start - 1]).strip()
        if not previous or previous.endswith((";", "begin", "end", ":", "else")) or previous.startswith("//"):
            break
        start -= 1
    return code_part(lines[start])


def classify(code, kinds):
    """control: a branch condition, a one-bit flag or handshake, an FSM state, a counter or pointer"""
    if CONDITION.search(code):
        return "control"
    match = LHS.search(code)
    if match is None:
        return "data"
    target = match.group(1)
    if kinds.get(target) in ("bit", "enum"):
        return "control"
    if re.search(r"(?:<=|=)\s*" + re.escape(target) + r"\s*[-+]", code):
        return "control"
    if kinds.get(target) == "vector" and target.startswith("state"):
        return "data"
    words = re.split(r"[_.\[\]\s]+", match.group(0).split("=")[0].rstrip("<"))
    return "control" if any(w in CONTROL_WORDS or w.endswith(("idx", "cnt", "ptr")) for w in words) else "data"


def candidates(patterns=()):
    """Every line where at least one operator applies: unit, file, line, class, operators. Patterns
    (shell style, harq_*) keep only the units they match."""
    rows = []
    for unit, path in unit_files():
        if patterns and not any(fnmatch.fnmatchcase(unit, p) for p in patterns):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        kinds = declared_kinds(lines)
        in_sim_only = 0
        for number, text in enumerate(lines, start=1):
            stripped = text.strip()
            if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef SIMULATION")):
                in_sim_only += 1
            elif stripped.startswith("`endif") and in_sim_only:
                in_sim_only -= 1
            if in_sim_only or not stripped or SKIP_LINE.search(text) or RESET.search(text):
                continue
            code = code_part(text)
            if not code.strip():
                continue
            ops = [name for name in OPERATOR_NAMES if mutate(code, name) is not None]
            if ops:
                head = statement_start(lines, number - 1)
                rows.append((unit, path, number, classify(head, kinds), ",".join(ops)))
    return rows


def pick_operator(path, number, ops):
    digest = hashlib.sha256(f"{path}:{number}".encode()).hexdigest()
    return ops[int(digest, 16) % len(ops)]


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


HEADER = (
    "# Mutants: deliberate test bugs, one-line RTL faults drawn by dv/mutants/draw.sh.\n"
    "# Each is applied only to a copy of rtl/ under build/mut/ by dv/mutants/run.sh, never to the product.\n"
    "# old and new are the line's code without indentation or end-of-line comment; test is the test expected\n"
    "# to kill it. status: killed, survived, no-build, line-gone, or pending with its reason.\n"
    "# dv/mutants/tests.tsv gives the runs of each row, dv/mutants/waivers.tsv the waived survivors.\n"
)


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def quotas(units, total):
    """One line for a group of under ten candidates, else an equal share, the rest to the largest units"""
    small = [u for u in units if units[u] < 10]
    names = sorted((u for u in units if u not in small), key=lambda u: (-units[u], u))
    share = {u: 1 for u in small}
    left = total - len(small)
    share.update({u: left // len(names) for u in names})
    for unit in names[: total - sum(share.values())]:
        share[unit] += 1
    return share


def pick(shuffled, count, existing):
    """Rows for count new lines, walking the shuffled candidates in order"""
    shuffled = [raw.rstrip("\n").split("\t") for raw in shuffled if raw.strip()]
    per_unit = {}
    available = {}
    for unit, _, _, klass, _ in shuffled:
        per_unit[unit] = per_unit.get(unit, 0) + 1
        available[(unit, klass)] = available.get((unit, klass), 0) + 1
    share = quotas(per_unit, count)
    # Class shares: half of each unit's lines, the odd line to the class that is behind overall
    # when the unit has lines of it, smallest shares first
    target = {}
    totals = {"control": 0, "data": 0}
    for unit in sorted(share, key=lambda u: (share[u], -per_unit[u], u)):
        for klass in ("control", "data"):
            target[(unit, klass)] = share[unit] // 2
            totals[klass] += share[unit] // 2
        if share[unit] % 2:
            klass = "data" if totals["data"] < totals["control"] else "control"
            other = "control" if klass == "data" else "data"
            if available.get((unit, klass), 0) <= target[(unit, klass)]:
                klass = other
            target[(unit, klass)] += 1
            totals[klass] += 1
    taken_lines = {(r["file"], int(r["line"])) for r in existing}
    taken = {key: 0 for key in target}
    next_id = max([int(r["id"][1:]) for r in existing] + [0]) + 1
    rows = []
    for unit, path, number, klass, ops in shuffled:
        number = int(number)
        if (path, number) in taken_lines or taken[(unit, klass)] >= target[(unit, klass)]:
            continue
        with open(path) as handle:
            text = handle.read().split("\n")[number - 1]
        operator = pick_operator(path, number, ops.split(","))
        code = code_part(text)
        rows.append(
            {
                "id": f"m{next_id:02d}",
                "unit": unit,
                "file": path,
                "line": number,
                "class": klass,
                "operator": operator,
                "old": code.strip(),
                "new": mutate(code, operator).strip(),
                "test": test_for(unit, path, code),
                "status": "pending: not run",
            }
        )
        next_id += 1
        taken_lines.add((path, number))
        taken[(unit, klass)] += 1
    if len(rows) != count:
        sys.exit(f"draw: only {len(rows)} of {count} lines fit the unit and class shares")
    return rows


def apply(row_id, root):
    """Apply one row to the copy under root; print the line used, or exit 3 when it is gone"""
    row = next((r for r in read_table() if r["id"] == row_id), None)
    if row is None:
        sys.exit(f"apply: no row {row_id}")
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [i for i, t in enumerate(lines) if code_part(t).strip() == row["old"]]
    if not matches:
        print(f"no line reads: {row['old']}")
        sys.exit(3)
    # Nearest exact match to the drawn line number, so an edit above it does not lose the row
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    comment = text[len(code_part(text)) :]
    lines[index] = indent + row["new"] + comment
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    print(f"applied {row_id} at {row['file']}:{index + 1}")


def set_status(row_id, status):
    rows = read_table()
    for row in rows:
        if row["id"] == row_id:
            row["status"] = status
    write_table(rows)


def main():
    command = sys.argv[1] if len(sys.argv) > 1 else ""
    if command == "candidates":
        for row in candidates(sys.argv[2:]):
            print("\t".join(str(f) for f in row))
    elif command == "pick":
        count = int(sys.argv[2])
        existing = read_table()
        write_table(existing + pick(sys.stdin, count, existing))
    elif command == "apply":
        apply(sys.argv[2], sys.argv[3])
    elif command == "field":
        row = next(r for r in read_table() if r["id"] == sys.argv[2])
        print(row[sys.argv[3]])
    elif command == "ids":
        print(" ".join(r["id"] for r in read_table()))
    elif command == "status":
        set_status(sys.argv[2], sys.argv[3])
    else:
        sys.exit("usage: mutants.py candidates [UNIT_PATTERN ...] | pick N | apply ID ROOT | field ID COL | ids | status ID TEXT")


if __name__ == "__main__":
    main()
