#!/usr/bin/env python3
# =============================================================================
# osd_tap_pmd_check.py : PMD seed taps against the reference model
# =============================================================================
"""Usage: osd_tap_pmd_check.py MODEL_LIB LOG"""

import ctypes
import sys

NTAPS = 9
NFILT = 4
# loads after the request: handover with its own job, handover after a full
# seed, and the two trial loads (plus, then minus)
# (cycle after the request, buffer, matrix of the job); the handover comes 8
# cycles after the full seed, which comes 15 cycles after a trial start
LOADS = {0: ((17, 0, "seed"),), 1: ((21, 0, "seed"),), 2: ((16, 0, "trial"), (18, 1, "trial")),
         3: ((16, 0, "trial"), (18, 1, "trial"), (36, 0, "seed"))}
TABLE_LAST = 128
EPOCH_MOD = 1 << 4  # EPOCH_W

IntRow = ctypes.c_int * 2
Matrix = IntRow * 4
Precomp = IntRow * NTAPS
Taps = ((ctypes.c_int * 2) * NTAPS * NFILT) * 2
Vector = ctypes.c_int * 3


def sat(v, bits):
    lim = 2 ** (bits - 1)
    return max(-lim, min(lim - 1, v))


def s16(v):
    """Tap and pre-compensation codes may be logged as unsigned 16-bit values."""
    return v - 65536 if v >= 32768 else v


def seed_matrix(conf, a, b):
    """Rows xx, xy, yx, yy of [[a, b], [-conj(b), conj(a)]] or the identity."""
    if not conf:
        return [(16384, 0), (0, 0), (0, 0), (16384, 0)]
    return [a, b, (sat(-b[0], 16), b[1]), (a[0], sat(-a[1], 16))]


def model_rotation(lib, offset, valid, entry):
    """Rotation pair of the stored offset, (16384, 0) without a valid offset."""
    if not valid:
        return 16384, 0
    c, s = ctypes.c_int(), ctypes.c_int()
    lib.osd_pmd_rotation(offset, entry, ctypes.byref(c), ctypes.byref(s))
    return c.value, s.value


def model_taps(lib, m, p, entry, precomp, rotation):
    mm = Matrix(*[IntRow(*row) for row in m])
    pc = Precomp(*[IntRow(*row) for row in precomp])
    out = Taps()
    lib.osd_pmd_seed_engine_rot(mm, Vector(*p), entry, rotation[0], rotation[1], pc, out)
    return [[[(out[s][f][k][0], out[s][f][k][1]) for k in range(NTAPS)] for f in range(NFILT)]
            for s in range(2)]


def parse(path):
    cases = []
    with open(path) as log:
        for line in log:
            w = line.split()
            if not w:
                continue
            if w[0] == "CASE":
                v = dict(label=w[1])
                v["conf"] = int(w[3])
                v["a"] = (int(w[5]), int(w[6]))
                v["b"] = (int(w[8]), int(w[9]))
                v["tau"] = int(w[11])
                v["weak"] = int(w[13])
                v["p"] = (int(w[15]), int(w[16]), int(w[17]))
                pc = [s16(int(x)) for x in w[19:19 + 2 * NTAPS]]
                v["precomp"] = [(pc[2 * k], pc[2 * k + 1]) for k in range(NTAPS)]
                v["path"] = int(w[20 + 2 * NTAPS])
                v["offset"] = int(w[22 + 2 * NTAPS])
                v["offset_valid"] = int(w[24 + 2 * NTAPS])
                v["loads"] = []
                cases.append(v)
            elif w[0] == "LOAD":
                t = [s16(int(x)) for x in w[7:]]
                taps = [[(t[2 * (f * NTAPS + k)], t[2 * (f * NTAPS + k) + 1])
                         for k in range(NTAPS)] for f in range(NFILT)]
                cases[-1]["loads"].append((int(w[3]), int(w[5]), taps))
            elif w[0] == "END":
                cases.append(None)
    return cases


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    lib = ctypes.CDLL(sys.argv[1])
    cases = parse(sys.argv[2])
    if not cases or cases[-1] is not None:
        print("FAIL log incomplete")
        return 1
    cases = cases[:-1]
    failed = 0
    epoch = None
    for v in cases:
        # full and handover seeds use entry 0 unless a trial started
        entry = 0 if v["weak"] else min(v["tau"], TABLE_LAST)
        seed_entry = entry if v["path"] == 3 else 0
        rotation = model_rotation(lib, v["offset"], v["offset_valid"], entry)
        seed_rotation = rotation if v["path"] == 3 else (16384, 0)
        expected = {"trial": model_taps(lib, seed_matrix(0, v["a"], v["b"]), v["p"], entry,
                                        v["precomp"], rotation),
                    "seed": model_taps(lib, seed_matrix(v["conf"], v["a"], v["b"]), v["p"],
                                       seed_entry, v["precomp"], seed_rotation)}
        problems = []
        want = LOADS[v["path"]]
        if len(v["loads"]) != len(want):
            problems.append("%d loads, expected %d" % (len(v["loads"]), len(want)))
        for (after, buf, job), (seen_after, seen_epoch, taps) in zip(want, v["loads"]):
            name = "minus" if buf else "plus"
            if seen_after != after:
                problems.append("%s load %d cycles after the request, expected %d" %
                                (name, seen_after, after))
            if epoch is not None and seen_epoch != (epoch + 1) % EPOCH_MOD:
                problems.append("epoch %d after %d" % (seen_epoch, epoch))
            epoch = seen_epoch
            ref = expected[job][buf]
            wrong = [(f, k, taps[f][k], ref[f][k]) for f in range(NFILT)
                     for k in range(NTAPS) if taps[f][k] != ref[f][k]]
            if wrong:
                f, k, seen, exp = wrong[0]
                problems.append("%s: %d of 36 taps differ, first filter %d tap %d seen %s "
                                "expected %s" % (name, len(wrong), f, k, seen, exp))
        if problems:
            failed += 1
            print("FAIL %s: entry %d p %s rotation %s | %s" % (v["label"], entry, v["p"], rotation,
                                                              "; ".join(problems)))
        else:
            print("pass %s: entry %d rotation %d %d" % (v["label"], entry, *rotation))
    print("tap PMD seed: %d of %d cases passed" % (len(cases) - failed, len(cases)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
