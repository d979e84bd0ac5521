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


def testbench_offsets(path):
    offsets = {}
    for line in open(path):
        m = re.match(r"\s*localparam bit \[11:0\] REG_(\w+) = 12'h([0-9A-Fa-f]+);", line)
        if m:
            offsets[m.group(1)] = int(m.group(2), 16)
    return offsets


def main():
    header = sys.argv[1] if len(sys.argv) > 1 else "sw/bnh_regs.h"
    package = sys.argv[2] if len(sys.argv) > 2 else "dv/tb/bnh_tb_pkg.sv"
    hdr = header_offsets(header)
    tb = testbench_offsets(package)
    failures = 0
    for name, offset in sorted(tb.items()):
        if name not in hdr:
            print("FAIL %s: missing from %s" % (name, header))
            failures += 1
        elif hdr[name] != offset:
            print("FAIL %s: header 0x%03x, testbench 0x%03x" % (name, hdr[name], offset))
            failures += 1
    print("%d passed, %d failed" % (len(tb) - failures, failures))
    return 1 if failures or not tb else 0


if __name__ == "__main__":
    sys.exit(main())
