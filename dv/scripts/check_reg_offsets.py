#!/usr/bin/env python3
import re
import sys


def header_offsets(path):
    offsets = {}
    for line in open(path):
        m = re.match(r"#define\s+BNH_(\w+?)(\(\w\))?\s+\(?(0x[0-9A-Fa-f]+)u", line)
        if m and not m.group(1).startswith("CNT_") or (m and m.group(1) in ("CNT_LO", "CNT_HI")):
            offsets[m.group(1)] = int(m.group(3), 16)
    return offsets


def header_counters(path):
    counters = {}
    for line in open(path):
        m = re.match(r"#define\s+BNH_CNT_(\w+?)\s+(\d+)u\s*$", line)
        if m:
            counters[m.group(1)] = int(m.group(2))
            continue
        # Per-class counters: base index plus the class
        m = re.match(r"#define\s+BNH_CNT_(\w+?)\(c\)\s+\((\d+)u \+ \(c\)\)", line)
        if m:
            for c in range(4):
                counters["%s_C%d" % (m.group(1), c)] = int(m.group(2)) + c
    return counters


def testbench_offsets(path):
    offsets = {}
    for line in open(path):
        m = re.match(r"\s*localparam bit \[11:0\] REG_(\w+) = 12'h([0-9A-Fa-f]+);", line)
        if m:
            offsets[m.group(1)] = int(m.group(2), 16)
    return offsets


def design_counters(path):
    counters = {}
    count = None
    for line in open(path):
        m = re.match(r"\s*localparam int unsigned NUM_CNT = (\d+);", line)
        if m:
            count = int(m.group(1))
        m = re.match(r"\s*CNT_(\w+)\s*=\s*\d+'d(\d+)", line)
        if m:
            counters[m.group(1)] = int(m.group(2))
    return counters, count


def main():
    header = sys.argv[1] if len(sys.argv) > 1 else "sw/bnh_regs.h"
    package = sys.argv[2] if len(sys.argv) > 2 else "dv/tb/bnh_tb_pkg.sv"
    design = sys.argv[3] if len(sys.argv) > 3 else "rtl/bnh_pkg.sv"
    hdr = header_offsets(header)
    tb = testbench_offsets(package)
    failures = 0
    checks = 0
    for name, offset in sorted(tb.items()):
        checks += 1
        if name not in hdr:
            print("FAIL %s: missing from %s" % (name, header))
            failures += 1
        elif hdr[name] != offset:
            print("FAIL %s: header 0x%03x, testbench 0x%03x" % (name, hdr[name], offset))
            failures += 1

    # Counter indices of the header against the design's, every counter named in both
    hdr_cnt = header_counters(header)
    rtl_cnt, num_cnt = design_counters(design)
    for name, index in sorted(rtl_cnt.items()):
        checks += 1
        if name not in hdr_cnt:
            print("FAIL CNT_%s: missing from %s" % (name, header))
            failures += 1
        elif hdr_cnt[name] != index:
            print("FAIL CNT_%s: header %d, design %d" % (name, hdr_cnt[name], index))
            failures += 1
    for name in sorted(set(hdr_cnt) - set(rtl_cnt)):
        checks += 1
        print("FAIL CNT_%s: missing from %s" % (name, design))
        failures += 1
    checks += 1
    if num_cnt is None or sorted(rtl_cnt.values()) != list(range(num_cnt)):
        print("FAIL counters: indices of %s are not 0 to NUM_CNT - 1" % design)
        failures += 1

    # The counter block ends below the top of the 4 KiB map
    checks += 1
    if num_cnt is None or hdr.get("CNT_LO", 0) + 8 * num_cnt > 0x1000:
        print("FAIL counters: block past 0xFFF")
        failures += 1
    print("%d passed, %d failed" % (checks - failures, failures))
    return 1 if failures or not tb or not rtl_cnt else 0


if __name__ == "__main__":
    sys.exit(main())
