#!/usr/bin/env python3
# Writes the held-record CRC vectors read by dv/harq/tb_harq_crc.sv, with CRCs from zlib.
#   python3 dv/scripts/gen_harq_crc_vectors.py [--seed N] [--out FILE]
# A record is a payload as received with its CRC field as received, corrections of payload bytes
# (offset from 0) and of CRC field bytes (0 is the low byte), and zlib's CRC-32 of the corrected
# payload with the corrected field.
import argparse
import os
import random
import zlib

OUT_DEFAULT = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "harq", "crc_s1.vec"))

# Payload lengths: both ends of the range, one byte short of each, and random ones
LENGTHS = [1, 2, 4095, 4096, 256, 17]
RANDOM_RECORDS = 6


def make_record(rng, length):
    sent = bytes(rng.randrange(256) for _ in range(length))
    field = zlib.crc32(sent).to_bytes(4, "little")
    payload = bytearray(sent)
    trailer = bytearray(field)
    fixes = []
    for _ in range(rng.randint(1, 6)):
        value = rng.randint(1, 255)
        if rng.random() < 0.2:
            where = rng.randrange(4)
            trailer[where] ^= value
            fixes.append(("t", where, value))
        else:
            where = rng.choice([0, length - 1, rng.randrange(length)])
            payload[where] ^= value
            fixes.append(("p", where, value))
    # Most records are corrected exactly, some keep one error or gain a wrong correction
    fate = rng.random()
    if fate < 0.15 and len(fixes) > 1:
        fixes.pop(rng.randrange(len(fixes)))
    elif fate < 0.25:
        fixes.append(("p", rng.randrange(length), rng.randint(1, 255)))
    rng.shuffle(fixes)
    return bytes(payload), bytes(trailer), fixes


def apply(payload, trailer, fixes):
    payload = bytearray(payload)
    trailer = bytearray(trailer)
    for kind, where, value in fixes:
        if kind == "t":
            trailer[where] ^= value
        else:
            payload[where] ^= value
    return zlib.crc32(payload), int.from_bytes(trailer, "little")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=OUT_DEFAULT)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lengths = LENGTHS + [rng.randint(1, 4096) for _ in range(RANDOM_RECORDS)]
    lines = [f"# gen_harq_crc_vectors.py --seed {args.seed}, generated, do not edit"]
    for length in lengths:
        payload, trailer, fixes = make_record(rng, length)
        crc, field = apply(payload, trailer, fixes)
        lines.append(f"rec {length} {zlib.crc32(payload):08x} {int.from_bytes(trailer, 'little'):08x}")
        lines.append("data " + payload.hex())
        for kind, where, value in fixes:
            lines.append(f"fix {kind} {where} {value:02x}")
        lines.append(f"end {crc:08x} {field:08x} {int(crc == field)}")
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
