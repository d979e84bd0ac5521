#!/usr/bin/env python3
# Writes the HARQ replay vectors read by dv/irs/tb_harq_replay.sv.
# Run from the repository root in a venv holding both reference libraries:
#   python3 -m venv build/harq/venv
#   build/harq/venv/bin/pip install galois reedsolo   (galois 0.4.12, reedsolo 1.7.0)
#   build/harq/venv/bin/python dv/scripts/gen_harq_vectors.py [--seed N] [--out FILE]
# Expected patterns are galois's decodes, and the script stops where reedsolo disagrees. Slot s is
# the coefficient of x^(255-s), index s-1 of a galois codeword.
import argparse
import importlib.metadata
import os
import random
import sys

import galois
import numpy as np
import reedsolo

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
ALPHA = GF(2)

N = 255
EXTRA = 16
SYN_MAX = 48
SUSPECT_T = 3
MODES = {"RS249": (1, 249), "RS239": (2, 239), "RS223": (3, 223)}
OUT_DEFAULT = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "harq", "replay_s1.vec"))

_codes = {}


def t_of(mode):
    return (N - MODES[mode][1]) // 2


def codes(mode):
    """First-reception code, combined code of 2t+16 roots, and reedsolo's combined codec."""
    if mode not in _codes:
        k = MODES[mode][1]
        nsym = N - k + EXTRA
        _codes[mode] = (
            galois.ReedSolomon(N, k, c=0, field=GF),
            galois.ReedSolomon(N, N - nsym, c=0, field=GF),
            reedsolo.RSCodec(nsym=nsym, nsize=N, fcr=0, prim=0x11D, generator=2, c_exp=8),
        )
    return _codes[mode]


# Row i evaluates a word at alpha^i; word[j] is the coefficient of x^(254-j)
POWERS = ALPHA**np.outer(np.arange(SYN_MAX), np.arange(N - 1, -1, -1))


def evaluate(word):
    """The word at alpha^0 to alpha^47."""
    return [int(v) for v in POWERS @ GF(word)]


def as_slots(word):
    return {j + 1: int(v) for j, v in enumerate(word) if int(v) != 0}


class Vector:
    def __init__(self, kind, mode, errors, rng, suspect=False, fix=None):
        """errors: slot -> value; fix: slot -> value of a crafted first correction."""
        self.kind, self.mode, self.suspect = kind, mode, suspect
        self.block = rng.randrange(1 << 12)
        self.lane = rng.randrange(1 << 4)
        c1, cl, rso = codes(mode)
        t = t_of(mode)
        nsyn = 2 * t + EXTRA
        msg = GF([rng.randrange(256) for _ in range(MODES[mode][1])])
        c = np.array(c1.encode(msg), dtype=np.int64)
        e = np.zeros(N, dtype=np.int64)
        for s, v in errors.items():
            e[s - 1] ^= v
        r = c ^ e
        self.errors = as_slots(e)

        # Combined syndromes, as the receiver forms them
        at_r, at_c, at_e = evaluate(r), evaluate(c), evaluate(e)
        syn = [at_r[i] ^ (at_c[i] if i >= 2 * t else 0) for i in range(nsyn)]
        if syn != at_e[:nsyn]:
            sys.exit("combined syndromes differ from the error pattern's")
        if any(at_c[:2 * t]):
            sys.exit("encoded word is not a codeword of its mode")
        self.syn = syn + [0] * (SYN_MAX - nsyn)

        # First correction of a suspect, from the mode's own decoder
        self.fix = {}
        self.first_wrong = False
        if suspect:
            first, nerr = c1.decode(GF(r), output="codeword", errors=True)
            if int(nerr) != SUSPECT_T:
                sys.exit("suspect vector not corrected in exactly %d symbols" % SUSPECT_T)
            self.fix = as_slots(np.array(first, dtype=np.int64) ^ r)
            if fix is not None and self.fix != fix:
                sys.exit("crafted first correction differs from galois's")
            self.first_wrong = bool(np.any(np.array(first, dtype=np.int64) ^ c))

        # Error pattern from the syndromes alone: decode e in the combined code
        dec, nerr = cl.decode(GF(e), output="codeword", errors=True)
        self.failed = int(nerr) < 0
        try:
            _, rso_cw, _ = rso.decode(bytearray(int(x) for x in e))
            rso_failed = False
        except reedsolo.ReedSolomonError:
            rso_failed = True
        if rso_failed != self.failed:
            sys.exit("galois and reedsolo disagree on a combined decode")
        if self.failed:
            self.net = {}
            return
        found = e ^ np.array(dec, dtype=np.int64)
        if list(rso_cw) != [int(x) for x in dec]:
            sys.exit("galois and reedsolo decode to different codewords")
        self.found = as_slots(found)
        net = dict(self.found)
        for s, v in self.fix.items():
            net[s] = net.get(s, 0) ^ v
            if net[s] == 0:
                del net[s]
        self.net = net

    def write(self, f):
        f.write("cw %s %d %d %d %d %d %d\n" % (
            self.kind, MODES[self.mode][0], self.block, self.lane, int(self.suspect),
            int(self.failed), len(self.net)))
        f.write("syn %s\n" % "".join("%02x" % v for v in reversed(self.syn)))
        fix = list(self.fix.items())
        f.write("fix %s\n" % " ".join("%02x %02x" % (s, v) for s, v in fix + [(0, 0)] *
                                      (SUSPECT_T - len(fix))))
        for s in sorted(self.net):
            f.write("%02x %02x\n" % (s, self.net[s]))


def random_errors(rng, slots, count):
    return {s: rng.randrange(1, 256) for s in rng.sample(slots, count)}


def beyond(rng, mode, count, stats):
    """Pattern of count errors that the combined code flags as failed."""
    _, cl, _ = codes(mode)
    while True:
        errors = random_errors(rng, range(1, N + 1), count)
        e = np.zeros(N, dtype=np.int64)
        for s, v in errors.items():
            e[s - 1] = v
        _, nerr = cl.decode(GF(e), output="codeword", errors=True)
        if int(nerr) < 0:
            return errors
        stats["miscorrecting patterns skipped"] += 1


def mode_vectors(rng, mode, stats):
    out = []
    t = t_of(mode)
    cap = t + EXTRA // 2
    k = MODES[mode][1]
    slots = list(range(1, N + 1))
    out.append(Vector("clean", mode, {}, rng))
    for n in (1, t):
        out.append(Vector("within_t", mode, random_errors(rng, slots, n), rng))
    for n in range(t + 1, cap + 1):
        for _ in range(3):
            out.append(Vector("combined", mode, random_errors(rng, slots, n), rng))
    parity = list(range(k + 1, N + 1))
    out.append(Vector("parity", mode, random_errors(rng, parity, min(cap, len(parity))), rng))
    mixed = random_errors(rng, parity, min(cap // 2, len(parity)))
    mixed.update(random_errors(rng, list(range(1, k + 1)), cap - len(mixed)))
    out.append(Vector("parity", mode, mixed, rng))
    # first and last slots, the ends of the Chien search
    ends = {1: rng.randrange(1, 256), N: rng.randrange(1, 256)}
    ends.update(random_errors(rng, list(range(2, N)), cap - 2))
    out.append(Vector("ends", mode, ends, rng))
    # runs of errors, four to a Chien beat; the run at the end is followed by one at the start
    for start in (N - cap + 1, 1, 97):
        run = {s: rng.randrange(1, 256) for s in range(start, start + cap)}
        out.append(Vector("cluster", mode, run, rng))
    for n in (cap + 1, cap + 2, cap + 5, 2 * cap, 100):
        out.append(Vector("fail", mode, beyond(rng, mode, n, stats), rng))
    return out


def low_weight_codeword(rng):
    """beta * x^j * g(x) of RS(255,249): seven nonzero symbols in consecutive slots."""
    c1, _, _ = codes("RS249")
    g = [int(x) for x in c1.generator_poly.coeffs]  # highest degree first
    if len(g) != 2 * t_of("RS249") + 1 or 0 in g:
        sys.exit("unexpected RS(255,249) generator")
    beta = GF(rng.randrange(1, 256))
    j = rng.randrange(0, N - len(g) + 1)
    # coefficient of x^(j+6-i) is g[i]; slot of x^p is 255-p
    return {N - (j + len(g) - 1 - i): int(beta * GF(v)) for i, v in enumerate(g)}


def crafted_suspect(rng, roles):
    """Error pattern e and first correction f with e + f a codeword d of weight seven.

    roles names each of the three corrected slots: 'cancel' outside d (the error there equals the
    correction, so the replay sends nothing), 'xor' in d with another value (both lists hold the
    slot), 'undo' in d with d's value (no error there, the replay takes the correction back).
    """
    d = low_weight_codeword(rng)
    inside = rng.sample(sorted(d), sum(1 for r in roles if r != "cancel"))
    outside = rng.sample([s for s in range(1, N + 1) if s not in d], roles.count("cancel"))
    fix = {}
    for role in roles:
        if role == "cancel":
            fix[outside.pop()] = rng.randrange(1, 256)
        elif role == "undo":
            s = inside.pop()
            fix[s] = d[s]
        else:
            s = inside.pop()
            fix[s] = rng.choice([v for v in range(1, 256) if v != d[s]])
    e = dict(d)
    for s, v in fix.items():
        e[s] = e.get(s, 0) ^ v
        if e[s] == 0:
            del e[s]
    return e, fix


def miscorrected(rng, count, stats):
    """count errors that RS(255,249) corrects wrongly in exactly three symbols."""
    c1, _, _ = codes("RS249")
    while True:
        errors = random_errors(rng, range(1, N + 1), count)
        e = np.zeros(N, dtype=np.int64)
        for s, v in errors.items():
            e[s - 1] = v
        _, nerr = c1.decode(GF(e), output="codeword", errors=True)
        if int(nerr) == SUSPECT_T:
            return errors
        stats["suspect searches"] += 1


def suspect_vectors(rng, stats):
    out = []
    for roles in (("undo", "undo", "undo"), ("cancel", "xor", "undo"), ("cancel", "cancel", "xor"),
                  ("xor", "xor", "xor"), ("cancel", "undo", "undo")):
        e, fix = crafted_suspect(rng, list(roles))
        out.append(Vector("suspect_crafted", "RS249", e, rng, suspect=True, fix=fix))
    for n in (4, 4, 5, 7, 11):
        out.append(Vector("suspect_wrong", "RS249", miscorrected(rng, n, stats), rng, suspect=True))
    for _ in range(4):
        errors = random_errors(rng, range(1, N + 1), SUSPECT_T)
        out.append(Vector("suspect_right", "RS249", errors, rng, suspect=True))
    for n in (12, 20):
        out.append(Vector("suspect_fail", "RS249", miscorrected(rng, n, stats), rng, suspect=True))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=OUT_DEFAULT)
    parser.add_argument("--rate", type=int, default=128,
                        help="RS(255,223) codewords of the rate run")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stats = {"miscorrecting patterns skipped": 0, "suspect searches": 0}

    vectors = []
    for mode in MODES:
        vectors += mode_vectors(rng, mode, stats)
    vectors += suspect_vectors(rng, stats)
    # decodable RS(255,223) words back to back, for the rate
    for _ in range(args.rate):
        n = rng.randrange(t_of("RS223") + 1, t_of("RS223") + EXTRA // 2 + 1)
        vectors.append(Vector("rate", "RS223", random_errors(rng, list(range(1, N + 1)), n), rng))

    for v in vectors:
        if v.kind in ("fail", "suspect_fail") and not v.failed:
            sys.exit("%s vector decoded" % v.kind)
        if v.kind not in ("fail", "suspect_fail") and v.failed:
            sys.exit("%s vector failed" % v.kind)
        if not v.failed and not v.suspect and v.found != v.errors:
            sys.exit("%s vector decoded to another pattern" % v.kind)
        if v.kind == "suspect_right" and v.net:
            sys.exit("right suspect with a net correction")
        if v.kind in ("suspect_wrong", "suspect_crafted") and not v.first_wrong:
            sys.exit("wrong suspect whose first correction was right")

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as f:
        f.write("# generated by dv/scripts/gen_harq_vectors.py --seed %d, do not edit\n"
                % args.seed)
        f.write("codewords %d\n" % len(vectors))
        for v in vectors:
            v.write(f)
    kinds = {}
    for v in vectors:
        outcome = "failed" if v.failed else "decoded"
        kinds.setdefault(v.kind, {"decoded": 0, "failed": 0})[outcome] += 1
    print("%s: %d codewords, seed %d, galois %s, reedsolo %s" % (
        args.out, len(vectors), args.seed, galois.__version__,
        importlib.metadata.version("reedsolo")))
    for kind, count in kinds.items():
        print("  %-16s %3d decoded %3d failed" % (kind, count["decoded"], count["failed"]))
    for name, count in stats.items():
        print("  %s: %d" % (name, count))


if __name__ == "__main__":
    main()
