#!/usr/bin/env python3
# Writes the IRS codec vectors read by dv/irs/tb_irs.sv.
# Run from the repository root in a venv holding both reference libraries:
#   python3 -m venv build/irs/venv
#   build/irs/venv/bin/pip install galois reedsolo   (galois 0.4.12 with numpy 2.4.6, reedsolo 1.7.0)
#   build/irs/venv/bin/python dv/scripts/gen_irs_vectors.py
# Every lane codeword is encoded and decoded with galois and again with
# reedsolo, and the syndromes offered to the kept store are evaluated by both;
# the script stops on any disagreement between the two.
import os
import random
import sys

import galois
import numpy as np
import reedsolo

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)

MODES = {"OFF": (0, 255), "RS249": (1, 249), "RS239": (2, 239), "RS223": (3, 223)}
BEAT = 64
SUSPECT_T = 3  # corrections that make an RS(255,249) word suspect
IR_VALUES = 16
HARQ_SYN_MAX = 48
KEEP_MAX = 512  # kept codewords per burst at the 2 MiB build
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


def syndromes(rx, count):
    """S_0 to S_(count-1) of a received lane word, slots 1 to 255."""
    alpha = GF.primitive_element
    syn = [int(x) for x in galois.Poly(GF(rx))(alpha ** np.arange(count))]
    syn2 = reedsolo.rs_calc_syndromes(bytearray(rx), count, fcr=0, generator=2)[1:]
    if syn != list(syn2):
        sys.exit("galois and reedsolo syndromes differ")
    return syn


def hexbeat(data):
    return bytes(reversed(bytes(data))).hex()


class Burst:
    def __init__(self, depth, mode, region, rng):
        self.depth, self.mode, self.region, self.rng = depth, mode, region, rng
        self.p = BEAT // depth
        self.k = MODES[mode][1]
        self.t = (255 - self.k) // 2
        self.errors = {}  # (beat, byte) -> xor value
        self.trunc_beats = None
        self.fullrate = 0
        self.miscorrected = 0
        self.harq = 0
        self.limit = 0
        self.fail_counts = set()  # error counts of the lanes made to fail
        self.wrong_suspects = 0
        self.shared_beats = 0  # beats with kept bytes and bytes of a block not kept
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

    def set_lane_errors(self, blk, lane, pattern):
        """pattern maps slot to error value"""
        for s, v in pattern.items():
            b = blk * self.block_beats() + s // self.p
            self.add_error(b, lane * self.p + s % self.p, v)

    def clean_lane(self, blk, lane):
        first = blk * self.block_beats()
        return [self.coded[first + s // self.p][lane * self.p + s % self.p] for s in range(1, 256)]

    def random_pattern(self, count, parity=0):
        """count slots with random values, at least parity of them in parity slots"""
        slots = self.rng.sample(range(self.k + 1, 256), parity)
        rest = [s for s in range(1, 256) if s not in slots]
        slots += self.rng.sample(rest, count - parity)
        return {s: self.rng.randint(1, 255) for s in slots}

    def suspect_errors(self, blk, lane, count, parity=0, wrong=True):
        """Errors that RS(255,249) corrects in exactly three symbols: wrongly for four or more
        errors, rightly for three"""
        clean = self.clean_lane(blk, lane)
        for _ in range(2000):
            pattern = self.random_pattern(count, parity)
            rx = list(clean)
            for s, v in pattern.items():
                rx[s - 1] ^= v
            ok, cw, nerr = decode_lane(rx, self.k)
            if ok and nerr == SUSPECT_T and (cw != clean) == wrong:
                self.set_lane_errors(blk, lane, pattern)
                return
        sys.exit("no suspect pattern found")

    def failing_errors(self, blk, lane, count, parity=0):
        """count errors that the decoder reports as failed"""
        clean = self.clean_lane(blk, lane)
        for _ in range(2000):
            pattern = self.random_pattern(count, parity)
            rx = list(clean)
            for s, v in pattern.items():
                rx[s - 1] ^= v
            if not decode_lane(rx, self.k)[0]:
                self.set_lane_errors(blk, lane, pattern)
                self.fail_counts.add(count)
                return
        sys.exit("no failing pattern found")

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
        """Output beats with fail, suspect and kept masks, per-block statistics and the
        codewords offered to the kept store."""
        rx = self.received()
        if self.mode == "OFF":
            return [(bytes(b), 0, 0, 0) for b in rx], [], []
        nbeats = len(rx) if self.trunc_beats is None else self.trunc_beats
        out, fail, suspect, keep, drop, stats, offers = [], [], [], [], [], [], []
        self.shared_beats = 0
        kept_total = 0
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
            lane_suspect, lane_fix, lane_syn = [], [], []
            for lane in range(self.depth):
                lanes[lane][0] = 0
                if trunc:
                    status.append(False)
                    lane_suspect.append(False)
                    lane_fix.append([])
                    lane_syn.append([])
                    continue
                received = list(lanes[lane][1:])
                ok, cw, nerr = decode_lane(received, self.k)
                clean = [self.coded[first + b][lane * self.p + j] for b in range(bb)
                         for j in range(self.p)][1:]
                if ok:
                    lanes[lane][1:] = cw
                    corrected += nerr
                    cw_corrected += nerr > 0
                    if cw != clean:
                        self.miscorrected += 1
                        if self.harq and self.mode == "RS249" and nerr == SUSPECT_T:
                            self.wrong_suspects += 1
                status.append(ok)
                lane_suspect.append(bool(self.harq) and self.mode == "RS249" and ok and
                                    nerr == SUSPECT_T)
                lane_fix.append([(n + 1, received[n] ^ cw[n]) for n in range(255)
                                 if ok and received[n] != cw[n]])
                lane_syn.append(syndromes(received, 2 * self.t + IR_VALUES) if self.harq else [])
            failed = status.count(False)
            flagged = self.depth if trunc else failed + lane_suspect.count(True)
            kept = bool(self.harq) and not trunc and flagged > 0 and kept_total + flagged <= self.limit
            dropped = bool(self.harq) and flagged > 0 and not kept
            if kept:
                kept_total += flagged
                for lane in range(self.depth):
                    if status[lane] and not lane_suspect[lane]:
                        continue
                    fix = lane_fix[lane] if lane_suspect[lane] else []
                    if lane_suspect[lane] and len(fix) != SUSPECT_T:
                        sys.exit("suspect without three corrections")
                    fix = fix + [(0, 0)] * (SUSPECT_T - len(fix))
                    syn = lane_syn[lane] + [0] * (HARQ_SYN_MAX - len(lane_syn[lane]))
                    offers.append((blk, lane, int(lane_suspect[lane]), fix, syn))
            limit = nbeats - first
            for (b, lane, s) in self.data_positions():
                if b >= limit:
                    break
                out.append(lanes[lane][s])
                fail.append(0 if status[lane] else 1)
                suspect.append(int(lane_suspect[lane]))
                keep.append(int(kept and (not status[lane] or lane_suspect[lane])))
                drop.append(int(dropped))
            stats.append((self.depth, corrected, failed, cw_corrected,
                          flagged if kept else 0,
                          (self.depth if trunc else failed) if self.harq and not kept else 0))
        while len(out) % BEAT:
            for v in (out, fail, suspect, keep, drop):
                v.append(0)
        beats = []
        for n in range(0, len(out), BEAT):
            mask = sum(f << i for i, f in enumerate(fail[n:n + BEAT]))
            smask = sum(f << i for i, f in enumerate(suspect[n:n + BEAT]))
            # a byte is kept when its own codeword was kept
            kmask = sum(f << i for i, f in enumerate(keep[n:n + BEAT]))
            if kmask and any(drop[n:n + BEAT]):
                self.shared_beats += 1
            beats.append((bytes(out[n:n + BEAT]), mask, smask, kmask))
        return beats, stats, offers

    def write(self, f):
        ins = [self.region[i:i + BEAT] for i in range(0, len(self.region), BEAT)]
        out, stats, offers = self.expected()
        rx_beats = len(self.coded) if self.trunc_beats is None else self.trunc_beats
        errs = sorted((b, i, v) for (b, i), v in self.errors.items() if b < rx_beats)
        f.write("burst %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
            MODES[self.mode][0], len(ins), len(self.coded), rx_beats,
            0 if self.trunc_beats is None else 1, len(errs), len(out), len(stats),
            self.fullrate, self.miscorrected, self.harq, self.limit, len(offers)))
        for b in ins:
            f.write(hexbeat(b) + "\n")
        for b in self.coded:
            f.write(hexbeat(b) + "\n")
        for b, i, v in errs:
            f.write("%d %d %02x\n" % (b, i, v))
        for data, mask, smask, kept in out:
            f.write("%s %016x %016x %016x\n" % (hexbeat(data), mask, smask, kept))
        for s in stats:
            f.write("%d %d %d %d %d %d\n" % s)
        for blk, lane, sus, fix, syn in offers:
            f.write("%d %d %d %s %s %s\n" % (
                blk, lane, sus, " ".join("%d" % p for p, _ in fix),
                " ".join("%02x" % v for _, v in fix), hexbeat(syn)))
        return len(offers), sum(o[2] for o in offers)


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


def harq_burst(depth, mode, blocks, rng, limit=KEEP_MAX):
    k = MODES[mode][1]
    b = Burst(depth, mode, region(rng, int(blocks * depth * k / BEAT)), rng)
    b.harq, b.limit = 1, limit
    return b


def harq_bursts(depth, rng):
    """Bursts with HARQ on, after the bursts above so that those stay as they were"""
    out = []
    for mode in ("RS249", "RS239", "RS223"):
        t = (255 - MODES[mode][1]) // 2
        # t+1 to t+8 errors, errors in parity slots, then a block without errors
        b = harq_burst(depth, mode, 4 if mode == "RS249" else 3, rng)
        step = depth // 8
        for lane in range(depth):
            if lane % step == 0:
                b.failing_errors(0, lane, t + 1 + lane // step)
            else:
                b.lane_errors(0, lane, rng.randint(0, t))
            if lane % 3 == 0:
                n = t + 1 + lane % 8
                b.failing_errors(1, lane, n, parity=min(2 * t, n // 2 + 1))
            elif lane % 3 == 1:
                n = rng.randint(1, t)
                b.set_lane_errors(1, lane, b.random_pattern(n, parity=n))
        if mode == "RS249":
            # wrong corrections in three symbols, right ones, one or two errors, failures
            for lane in range(depth):
                if lane % 4 == 0:
                    b.suspect_errors(3, lane, 4 + lane % 5, parity=lane % 3)
                elif lane % 4 == 1:
                    b.suspect_errors(3, lane, 3, parity=(lane // 4) % 4, wrong=False)
                elif lane % 4 == 2:
                    b.lane_errors(3, lane, rng.randint(1, 2))
                else:
                    b.failing_errors(3, lane, rng.randint(t + 1, t + 8))
        out.append(b)
    # all or none against a small limit, then the count restarts with the next burst
    b = harq_burst(depth, "RS249", 5, rng, limit=5)
    for blk, (fails, suspects) in enumerate(((2, 1), (0, 3), (1, 1), (1, 0), (0, 0))):
        lanes = rng.sample(range(depth), fails + suspects + 2)
        for lane in lanes[:fails]:
            b.failing_errors(blk, lane, rng.randint(4, 11))
        for n, lane in enumerate(lanes[fails:fails + suspects]):
            b.suspect_errors(blk, lane, 3 if n % 2 else rng.randint(4, 8), parity=n % 3,
                             wrong=n % 2 == 0)
        for lane in lanes[fails + suspects:]:
            b.lane_errors(blk, lane, rng.randint(1, 2))
    out.append(b)
    b = harq_burst(depth, "RS239", 3, rng, limit=2)
    for blk, fails in enumerate((2, 1, 0)):
        lanes = rng.sample(range(depth), depth)
        for lane in lanes[:fails]:
            b.failing_errors(blk, lane, rng.randint(9, 16))
        for lane in lanes[fails:]:
            b.lane_errors(blk, lane, rng.randint(0, 8))
    out.append(b)
    b = harq_burst(depth, "RS223", 2, rng, limit=0)
    for blk in range(b.nblk):
        for lane in rng.sample(range(depth), 3):
            b.failing_errors(blk, lane, rng.randint(17, 24))
    out.append(b)
    # FEC off with HARQ on
    b = Burst(depth, "OFF", region(rng, 5), rng)
    b.harq, b.limit = 1, KEEP_MAX
    out.append(b)
    # truncated in the second block
    b = harq_burst(depth, "RS239", 3, rng)
    for blk in range(b.nblk):
        for lane in rng.sample(range(depth), 2):
            b.failing_errors(blk, lane, rng.randint(9, 16))
    b.trunc_beats = b.block_beats() + b.block_beats() // 2
    out.append(b)
    # full rate, t = 16 errors in every codeword and failures, for the latency with HARQ on
    b = harq_burst(depth, "RS223", 6, rng)
    b.fullrate = 1
    for blk in range(b.nblk):
        for lane in range(depth):
            if (blk + lane) % 5 == 0:
                b.failing_errors(blk, lane, rng.randint(17, 24))
            else:
                b.lane_errors(blk, lane, 16)
    out.append(b)
    # full rate with a kept suspect in every block, so every block reads its parity beats
    b = harq_burst(depth, "RS249", 5, rng)
    b.fullrate = 1
    for blk in range(b.nblk):
        for lane in range(depth):
            if lane % 3 == 0:
                b.suspect_errors(blk, lane, 3, parity=1 + (blk + lane) % 3, wrong=False)
            elif lane % 3 == 1:
                b.failing_errors(blk, lane, rng.randint(4, 11))
            else:
                b.lane_errors(blk, lane, rng.randint(0, 2))
    out.append(b)
    # HARQ off again straight after
    b = Burst(depth, "RS249", region(rng, 2 * depth), rng)
    b.lane_errors(0, 0, 3)
    b.lane_errors(0, 1, 5)
    out.append(b)
    return out


def main():
    os.makedirs(OUT_DIR, exist_ok=True)
    for depth, seed in ((8, 8), (16, 16)):
        rng = random.Random(seed)
        bursts = bursts_for_depth(depth, rng)
        bursts += harq_bursts(depth, rng)
        path = os.path.join(OUT_DIR, "d%d.vec" % depth)
        offers = suspects = 0
        with open(path, "w") as f:
            f.write("# generated by dv/scripts/gen_irs_vectors.py, do not edit\n")
            f.write("bursts %d\n" % len(bursts))
            for b in bursts:
                n, sus = b.write(f)
                offers += n
                suspects += sus
        for mode in ("RS249", "RS239", "RS223"):
            t = (255 - MODES[mode][1]) // 2
            counts = set().union(*(b.fail_counts for b in bursts if b.mode == mode))
            if not set(range(t + 1, t + 9)) <= counts:
                sys.exit("%s: no failed codeword with some of t+1 to t+8 errors" % mode)
        mis = sum(b.miscorrected for b in bursts)
        wrong = sum(b.wrong_suspects for b in bursts)
        shared = sum(b.shared_beats for b in bursts)
        if shared == 0:
            sys.exit("no beat with kept bytes and bytes of a block not kept")
        print("%s: %d bursts, %d miscorrected codewords, %d offered codewords (%d suspect), %d suspect"
              " codewords corrected wrongly, %d beats with kept bytes and bytes of a block not kept"
              % (path, len(bursts), mis, offers, suspects, wrong, shared))


if __name__ == "__main__":
    main()
