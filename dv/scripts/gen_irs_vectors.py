#!/usr/bin/env python3
# Writes the IRS codec vectors read by dv/irs/tb_irs.sv.
# Run from the repository root in a venv holding both reference libraries:
#   python3 -m venv build/irs/venv
#   build/irs/venv/bin/pip install galois reedsolo   (galois 0.4.12, reedsolo 1.7.0)
#   build/irs/venv/bin/python dv/scripts/gen_irs_vectors.py
# Every lane codeword is encoded and decoded with galois and again with
# reedsolo; the script stops on any disagreement between the two.
import os
import random
import sys

import galois
import reedsolo

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)

MODES = {"OFF": (0, 255), "RS249": (1, 249), "RS239": (2, 239), "RS223": (3, 223)}
BEAT = 64
OUT_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "irs"))

_codecs = {}


def codecs(k):
    if k not in _codecs:
        _codecs[k] = (
            galois.ReedSolomon(255, k, c=0),
            reedsolo.RSCodec(nsym=255 - k, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8),
        )
    return _codecs[k]


def encode_lane(msg, k):
    gal, rso = codecs(k)
    cw = [int(x) for x in gal.encode(GF(msg))]
    cw2 = list(rso.encode(bytearray(msg)))
    if cw != cw2:
        sys.exit("galois and reedsolo encodings differ")
    return cw


def decode_lane(rx, k):
    """Returns (ok, codeword, corrected symbols); rx is 255 symbols."""
    gal, rso = codecs(k)
    dec, nerr = gal.decode(GF(rx), output="codeword", errors=True)
    gal_ok = int(nerr) >= 0
    try:
        _, rso_cw, errata = rso.decode(bytearray(rx))
        rso_ok = True
    except reedsolo.ReedSolomonError:
        rso_ok = False
    if gal_ok != rso_ok:
        sys.exit("galois and reedsolo disagree on decodability")
    if not gal_ok:
        return False, list(rx), 0
    cw = [int(x) for x in dec]
    if cw != list(rso_cw) or int(nerr) != len(errata):
        sys.exit("galois and reedsolo decode to different codewords")
    return True, cw, int(nerr)


def hexbeat(data):
    return bytes(reversed(bytes(data))).hex()


class Burst:
    def __init__(self, depth, mode, region, rng):
        self.depth, self.mode, self.region, self.rng = depth, mode, region, rng
        self.p = BEAT // depth
        self.k = MODES[mode][1]
        self.errors = {}  # (beat, byte) -> xor value
        self.trunc_beats = None
        self.fullrate = 0
        self.miscorrected = 0
        self.coded = self.encode()

    # slot positions that carry data, in stream order within a block
    def data_positions(self):
        pos = []
        for b in range(256 // self.p):
            for i in range(BEAT):
                s = b * self.p + i % self.p
                if 1 <= s <= self.k:
                    pos.append((b, i // self.p, s))
        return pos

    def encode(self):
        if self.mode == "OFF":
            return [self.region[i:i + BEAT] for i in range(0, len(self.region), BEAT)]
        per_block = self.depth * self.k
        nblk = -(-len(self.region) // per_block)
        data = list(self.region) + [0] * (nblk * per_block - len(self.region))
        self.nblk = nblk
        beats = []
        for blk in range(nblk):
            chunk = data[blk * per_block:(blk + 1) * per_block]
            lanes = [[0] * 256 for _ in range(self.depth)]
            for n, (_, lane, s) in enumerate(self.data_positions()):
                lanes[lane][s] = chunk[n]
            for lane in range(self.depth):
                cw = encode_lane(lanes[lane][1:self.k + 1], self.k)
                lanes[lane][1:] = cw
            for b in range(256 // self.p):
                beats.append([lanes[i // self.p][b * self.p + i % self.p] for i in range(BEAT)])
        return beats

    def block_beats(self):
        return 256 // self.p

    def add_error(self, beat, byte, value):
        key = (beat, byte)
        self.errors[key] = self.errors.get(key, 0) ^ value
        if self.errors[key] == 0:
            del self.errors[key]

    def lane_errors(self, blk, lane, count, pad=False):
        slots = self.rng.sample(range(1, 256), count)
        if pad:
            slots.append(0)
        for s in slots:
            b = blk * self.block_beats() + s // self.p
            self.add_error(b, lane * self.p + s % self.p, self.rng.randint(1, 255))

    def burst_error(self, start_beat, start_byte, length):
        pos = start_beat * BEAT + start_byte
        for n in range(length):
            q = pos + n
            self.add_error(q // BEAT, q % BEAT, self.rng.randint(1, 255))

    def received(self):
        rx = [list(b) for b in self.coded]
        for (b, i), v in self.errors.items():
            rx[b][i] ^= v
        return rx

    def expected(self):
        """Output beats with fail masks, and per-block statistics."""
        rx = self.received()
        if self.mode == "OFF":
            return [(bytes(b), 0) for b in rx], []
        nbeats = len(rx) if self.trunc_beats is None else self.trunc_beats
        out, fail, stats = [], [], []
        bb = self.block_beats()
        for blk in range(self.nblk):
            first = blk * bb
            if first >= nbeats:
                break
            lanes = [[0] * 256 for _ in range(self.depth)]
            for b in range(bb):
                for i in range(BEAT):
                    lanes[i // self.p][b * self.p + i % self.p] = rx[first + b][i]
            trunc = first + bb > nbeats or (self.trunc_beats is not None and first + bb == nbeats)
            status, corrected, cw_corrected = [], 0, 0
            for lane in range(self.depth):
                lanes[lane][0] = 0
                if trunc:
                    status.append(False)
                    continue
                ok, cw, nerr = decode_lane(lanes[lane][1:], self.k)
                clean = [self.coded[first + b][lane * self.p + j] for b in range(bb)
                         for j in range(self.p)][1:]
                if ok:
                    lanes[lane][1:] = cw
                    corrected += nerr
                    cw_corrected += nerr > 0
                    if cw != clean:
                        self.miscorrected += 1
                status.append(ok)
            limit = nbeats - first
            for (b, lane, s) in self.data_positions():
                if b >= limit:
                    break
                out.append(lanes[lane][s])
                fail.append(0 if status[lane] else 1)
            stats.append((self.depth, corrected, status.count(False), cw_corrected))
        while len(out) % BEAT:
            out.append(0)
            fail.append(0)
        beats = []
        for n in range(0, len(out), BEAT):
            mask = sum(f << i for i, f in enumerate(fail[n:n + BEAT]))
            beats.append((bytes(out[n:n + BEAT]), mask))
        return beats, stats

    def write(self, f):
        ins = [self.region[i:i + BEAT] for i in range(0, len(self.region), BEAT)]
        out, stats = self.expected()
        rx_beats = len(self.coded) if self.trunc_beats is None else self.trunc_beats
        errs = sorted((b, i, v) for (b, i), v in self.errors.items() if b < rx_beats)
        f.write("burst %d %d %d %d %d %d %d %d %d %d\n" % (
            MODES[self.mode][0], len(ins), len(self.coded), rx_beats,
            0 if self.trunc_beats is None else 1, len(errs), len(out), len(stats),
            self.fullrate, self.miscorrected))
        for b in ins:
            f.write(hexbeat(b) + "\n")
        for b in self.coded:
            f.write(hexbeat(b) + "\n")
        for b, i, v in errs:
            f.write("%d %d %02x\n" % (b, i, v))
        for data, mask in out:
            f.write("%s %016x\n" % (hexbeat(data), mask))
        for s in stats:
            f.write("%d %d %d %d\n" % s)


def region(rng, beats):
    return bytes(rng.getrandbits(8) for _ in range(beats * BEAT))


def bursts_for_depth(depth, rng):
    out = []
    bb = 256 // (BEAT // depth)
    for mode in ("RS249", "RS239", "RS223"):
        t = (255 - MODES[mode][1]) // 2
        per_block_beats = depth * MODES[mode][1] / BEAT
        # within t: every count from 0 to t across the lanes
        b = Burst(depth, mode, region(rng, int(2 * per_block_beats) + 3), rng)
        for blk in range(b.nblk):
            for lane in range(depth):
                b.lane_errors(blk, lane, (lane + blk * depth) % (t + 1), pad=(lane == 1))
        out.append(b)
        # beyond t: t+1 to 2t, mixed with correctable lanes
        b = Burst(depth, mode, region(rng, int(2 * per_block_beats)), rng)
        for blk in range(b.nblk):
            for lane in range(depth):
                n = t + 1 + (lane + blk) % t if lane % 2 == 0 else rng.randint(0, t)
                b.lane_errors(blk, lane, n)
        out.append(b)
        # byte bursts across lanes
        b = Burst(depth, mode, region(rng, int(per_block_beats) + 1), rng)
        b.burst_error(3, 10, BEAT * t // (BEAT // depth) // 2)
        b.burst_error(bb + 7, 0, rng.randint(8, 3 * BEAT))
        out.append(b)
        # short region, one partial block
        out.append(Burst(depth, mode, region(rng, 1), rng))
    # plain region
    out.append(Burst(depth, "OFF", region(rng, 9), rng))
    # t = 16 errors in every codeword, full rate, for latency
    b = Burst(depth, "RS223", region(rng, int(6 * depth * 223 / BEAT)), rng)
    b.fullrate = 1
    for blk in range(b.nblk):
        for lane in range(depth):
            b.lane_errors(blk, lane, 16)
    out.append(b)
    # mode change straight after, then plain, then coded again
    b = Burst(depth, "RS249", region(rng, 2 * depth), rng)
    b.fullrate = 1
    out.append(b)
    b = Burst(depth, "OFF", region(rng, 3), rng)
    b.fullrate = 1
    out.append(b)
    # truncated in the second block, and right at the first beat of a block
    b = Burst(depth, "RS239", region(rng, int(3 * depth * 239 / BEAT)), rng)
    for blk in range(b.nblk):
        for lane in range(depth):
            b.lane_errors(blk, lane, rng.randint(0, 8))
    b.trunc_beats = bb + bb // 2
    out.append(b)
    b = Burst(depth, "RS223", region(rng, int(2 * depth * 223 / BEAT)), rng)
    b.trunc_beats = bb + 1
    out.append(b)
    # trailing coded burst after a truncation
    b = Burst(depth, "RS223", region(rng, 4), rng)
    b.lane_errors(0, 0, 5)
    out.append(b)
    return out


def main():
    os.makedirs(OUT_DIR, exist_ok=True)
    for depth, seed in ((8, 8), (16, 16)):
        rng = random.Random(seed)
        bursts = bursts_for_depth(depth, rng)
        path = os.path.join(OUT_DIR, "d%d.vec" % depth)
        with open(path, "w") as f:
            f.write("# generated by dv/scripts/gen_irs_vectors.py, do not edit\n")
            f.write("bursts %d\n" % len(bursts))
            for b in bursts:
                b.write(f)
        mis = sum(b.miscorrected for b in bursts)
        print("%s: %d bursts, %d miscorrected codewords" % (path, len(bursts), mis))


if __name__ == "__main__":
    main()
