#!/usr/bin/env python3
import argparse
import itertools
import random

FIELD_BITS = 104
INFO_BITS = 120
WORDS = 10
BLOCK_BYTES = 32
GOLAY_POLY = 0xC75  # x^11 + x^10 + x^6 + x^5 + x^4 + x^2 + 1

BURST_FIELDS = (("btype", 2), ("epoch", 8), ("burst_num", 16), ("mode", 2),
                ("req_mode", 2), ("req_frag", 4), ("ack_len", 16))
FRAG_FIELDS = (("ftype", 2), ("brk", 1), ("cls", 2), ("seq", 16),
               ("class_seq", 16), ("len_m1", 12), ("ffo_valid", 1), ("ffo", 12))


def crc16(data):
    """CRC-16, polynomial 0x1021, initial 0xFFFF, MSB first, no final XOR."""
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


def fields_crc(fields):
    return crc16(fields.to_bytes(FIELD_BITS // 8, "little"))


def golay_encode(message):
    remainder = message << 11
    for degree in range(22, 10, -1):
        if remainder >> degree & 1:
            remainder ^= GOLAY_POLY << (degree - 11)
    word = (message << 12) | ((remainder & 0x7FF) << 1)
    return word | (bin(word).count("1") & 1)


def encode(fields):
    """104 field bits to the 32-byte code block."""
    info = (fields_crc(fields) << FIELD_BITS) | fields
    block = 0
    for w in range(WORDS):
        word = golay_encode(info >> (12 * w) & 0xFFF)
        for j in range(24):
            block |= (word >> j & 1) << (10 * j + w)
    return block.to_bytes(BLOCK_BYTES, "little")


def deinterleave(block):
    bits = int.from_bytes(block, "little")
    return [sum((bits >> (10 * j + w) & 1) << j for j in range(24))
            for w in range(WORDS)]


# Syndrome table of every pattern of weight 3 or less. Built by enumeration,
# so it checks the algebraic decoder of the RTL independently.
def _syndrome(word):
    return (golay_encode(word >> 12) ^ word) & 0xFFF


_COSET = {}
for weight in range(4):
    for positions in itertools.combinations(range(24), weight):
        pattern = sum(1 << p for p in positions)
        _COSET[_syndrome(pattern)] = pattern


def decode(block):
    """Returns (fields, ok, bits corrected); ok covers words and CRC only."""
    info = 0
    words_ok = True
    corrected = 0
    for w, word in enumerate(deinterleave(block)):
        pattern = _COSET.get(_syndrome(word))
        if pattern is None:
            words_ok = False
            pattern = 0
        corrected += bin(pattern).count("1")
        info |= ((word ^ pattern) >> 12) << (12 * w)
    fields = info & ((1 << FIELD_BITS) - 1)
    ok = words_ok and (info >> FIELD_BITS) == fields_crc(fields)
    return fields, ok, corrected


def pack(layout, values):
    fields, shift = 0, 0
    for name, width in layout:
        fields |= (values.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return fields


def show(title, fields):
    block = encode(fields)
    print(f"{title}")
    print(f"  fields F[103:0] = 0x{fields:026x}")
    print(f"  CRC-16          = 0x{fields_crc(fields):04x}")
    for row in range(0, BLOCK_BYTES, 16):
        print(f"  bytes {row:2d}-{row + 15:2d}  " +
              " ".join(f"{b:02x}" for b in block[row:row + 16]))


def corrupt(block, rng, weights):
    block = bytearray(block)
    for w, weight in enumerate(weights):
        for j in rng.sample(range(24), weight):
            bit = 10 * j + w
            block[bit // 8] ^= 1 << (bit % 8)
    return bytes(block)


def self_check(count, seed):
    rng = random.Random(seed)
    assert crc16(b"123456789") == 0x29B1
    for _ in range(count):
        fields = rng.getrandbits(FIELD_BITS)
        block = encode(fields)
        weights = [rng.randint(0, 3) for _ in range(WORDS)]
        assert decode(corrupt(block, rng, weights)) == (fields, True, sum(weights))
        weights[rng.randrange(WORDS)] = 4
        assert not decode(corrupt(block, rng, weights))[1]
    print(f"self check: {count} blocks, 0 to 3 errors per word decoded, "
          "4 errors in a word rejected")


def main():
    parser = argparse.ArgumentParser(
        description="Header code reference: CRC-16, Golay words, code block")
    parser.add_argument("--fields", type=lambda s: int(s, 0),
                        help="encode these 104 field bits and print the block")
    parser.add_argument("--check", type=int, metavar="N", default=0,
                        help="encode, corrupt and decode N random blocks")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.fields is not None:
        show("fields", args.fields & ((1 << FIELD_BITS) - 1))
        return
    if args.check:
        self_check(args.check, args.seed)
        return
    print(f"CRC-16 of ASCII 123456789 = 0x{crc16(b'123456789'):04x}")
    show("burst header: DATA, epoch 0x5a, burst 0x1234, mode RS(255,239), "
         "req_mode RS(255,249), req_frag 3, ack_len 48",
         pack(BURST_FIELDS, {"btype": 0, "epoch": 0x5A, "burst_num": 0x1234,
                             "mode": 2, "req_mode": 1, "req_frag": 3,
                             "ack_len": 48}))
    show("fragment header: DATA, class 1, seq 0x0102, class_seq 0x0080, "
         "1024 bytes, ffo 0x010",
         pack(FRAG_FIELDS, {"ftype": 0, "cls": 1, "seq": 0x0102,
                            "class_seq": 0x0080, "len_m1": 1023,
                            "ffo_valid": 1, "ffo": 0x010}))
    show("fragment header: END", pack(FRAG_FIELDS, {"ftype": 2}))


if __name__ == "__main__":
    main()
