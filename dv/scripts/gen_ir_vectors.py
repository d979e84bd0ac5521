#!/usr/bin/env python3
# Writes the redundancy value vectors read by dv/irs/tb_irs_enc.sv.
# Run from the repository root in a venv holding galois:
#   python3 -m venv build/irs/venv
#   build/irs/venv/bin/pip install galois   (galois 0.4.12 with numpy 2.4.6)
#   build/irs/venv/bin/python dv/scripts/gen_ir_vectors.py
# Codewords are encoded and evaluated with galois. Every codeword is checked to vanish at the
# generator's roots, and every value is computed again by Horner's rule in plain integers; the
# script stops on any disagreement.
import os
import random
import sys

import galois
import numpy

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)

MODES = {"OFF": (0, 255), "RS249": (1, 249), "RS239": (2, 239), "RS223": (3, 223)}
BEAT = 64
IR_VALUES = 16
OUT_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "irs"))

_codecs = {}


def codec(k):
    if k not in _codecs:
        _codecs[k] = galois.ReedSolomon(255, k, c=0, field=GF)
    return _codecs[k]


# PLAIN INTEGER FIELD, FOR THE SECOND COMPUTATION
def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        if a & 0x100:
            a ^= 0x11D
        b >>= 1
    return product


def gf_pow2(e):
    value = 1
    for _ in range(e % 255):
        value = gf_mul(value, 2)
    return value


def horner(symbols, root):
    acc = 0
    for s in symbols:
        acc = gf_mul(acc, root) ^ s
    return acc


def ir_values(cw, t):
    """c(alpha^(2t+j)), j = 0 to 15; cw is slots 1 to 255, slot 1 the highest degree"""
    poly = galois.Poly(GF(cw))
    alpha = GF.primitive_element
    checks = poly(alpha ** numpy.arange(2 * t))
    if numpy.any(checks != 0):
        sys.exit("galois codeword does not vanish at the generator roots")
    values = [int(v) for v in poly(alpha ** numpy.arange(2 * t, 2 * t + IR_VALUES))]
    again = [horner(cw, gf_pow2(2 * t + j)) for j in range(IR_VALUES)]
    if values != again:
        sys.exit("galois and the integer Horner sums differ")
    return values


def hexbytes(data):
    return bytes(reversed(bytes(data))).hex()


class Burst:
    def __init__(self, depth, mode, nin, last_bytes, rng):
        self.depth, self.mode = depth, mode
        self.p = BEAT // depth
        self.k = MODES[mode][1]
        self.t = (255 - self.k) // 2
        self.last_bytes = last_bytes
        # Bytes of the last beat past last_bytes are the zero pad the assembler sends
        self.ins = []
        for n in range(nin):
            beat = [rng.getrandbits(8) for _ in range(BEAT)]
            if n == nin - 1:
                beat[last_bytes:] = [0] * (BEAT - last_bytes)
            self.ins.append(beat)
        self.coded = []
        self.values = []  # per block, per lane, 16 values
        if nin == 0:
            return
        if mode == "OFF":
            self.coded = [list(b) for b in self.ins]
            return
        self.encode()

    def block_beats(self):
        return 256 // self.p

    def encode(self):
        data = [x for b in self.ins for x in b]
        used = (len(self.ins) - 1) * BEAT + self.last_bytes
        per_block = self.depth * self.k
        nblk = -(-used // per_block)
        data = data[:used] + [0] * (nblk * per_block - used)
        # slot of every data byte, in stream order within a block
        order = []
        for b in range(self.block_beats()):
            for i in range(BEAT):
                s = b * self.p + i % self.p
                if 1 <= s <= self.k:
                    order.append((i // self.p, s))
        for blk in range(nblk):
            chunk = data[blk * per_block:(blk + 1) * per_block]
            lanes = [[0] * 256 for _ in range(self.depth)]
            for n, (lane, s) in enumerate(order):
                lanes[lane][s] = chunk[n]
            block_values = []
            for lane in range(self.depth):
                cw = [int(x) for x in codec(self.k).encode(GF(lanes[lane][1:self.k + 1]))]
                lanes[lane][1:] = cw
                block_values.append(ir_values(cw, self.t))
            self.values.append(block_values)
            for b in range(self.block_beats()):
                self.coded.append([lanes[i // self.p][b * self.p + i % self.p] for i in range(BEAT)])

    def write(self, f):
        f.write("burst %d %d %d %d %d\n" % (MODES[self.mode][0], len(self.ins), self.last_bytes,
                                            len(self.coded), len(self.values)))
        for b in self.ins:
            f.write(hexbytes(b) + "\n")
        for b in self.coded:
            f.write(hexbytes(b) + "\n")
        for block_values in self.values:
            for values in block_values:
                f.write(hexbytes(values) + "\n")


def bursts_for_depth(depth, rng):
    out = []

    def add(mode, nin, last_bytes=None):
        if last_bytes is None:
            last_bytes = 4 * rng.randint(1, BEAT // 4)
        out.append(Burst(depth, mode, nin, last_bytes, rng))

    coded = ("RS249", "RS239", "RS223")
    for mode in coded:
        k = MODES[mode][1]
        per_block = depth * k
        # a single beat, one block
        add(mode, 1)
        # exactly one block of data, and one more byte word
        whole = -(-per_block // BEAT)
        add(mode, whole, per_block - (whole - 1) * BEAT)
        add(mode, whole + 1, 4)
        # random lengths up to four blocks
        for _ in range(3):
            add(mode, rng.randint(2, 4 * per_block // BEAT))
    # FEC off and a header alone, between coded bursts
    add("OFF", rng.randint(1, 20))
    add("RS239", rng.randint(1, 2 * depth * 239 // BEAT))
    add("RS223", 0, BEAT)
    add("OFF", 1)
    # a longer burst and mode changes from burst to burst
    add("RS249", 8 * depth * 249 // BEAT)
    for _ in range(6):
        add(rng.choice(coded), rng.randint(1, 2 * depth * 223 // BEAT))
    return out


def main():
    os.makedirs(OUT_DIR, exist_ok=True)
    for depth, seed in ((8, 108), (16, 116)):
        rng = random.Random(seed)
        bursts = bursts_for_depth(depth, rng)
        path = os.path.join(OUT_DIR, "ir_d%d.vec" % depth)
        with open(path, "w") as f:
            f.write("# generated by dv/scripts/gen_ir_vectors.py with galois %s, do not edit\n"
                    % galois.__version__)
            f.write("bursts %d\n" % len(bursts))
            for b in bursts:
                b.write(f)
        codewords = sum(len(b.values) * depth for b in bursts)
        print("%s: %d bursts, %d codewords with values" % (path, len(bursts), codewords))


if __name__ == "__main__":
    main()
