#!/usr/bin/env python3
# =============================================================================
# osd_tap_pmd_check.py : PMD seed taps against the reference model
# =============================================================================
"""Usage: osd_tap_pmd_check.py MODEL_LIB LOG"""

import ctypes
import sys

NTAPS = 9
NFILT = 4
HOV_OWN_JOB_LAT = 17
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


def seed_matrix(conf, a, b):
    """Rows xx, xy, yx, yy of [[a, b], [-conj(b), conj(a)]] or the identity."""
    if not conf:
        return [(16384, 0), (0, 0), (0, 0), (16384, 0)]
    return [a, b, (sat(-b[0], 16), b[1]), (a[0], sat(-a[1], 16))]


def model_taps(lib, m, p, entry, precomp):
    mm = Matrix(*[IntRow(*row) for row in m])
    pc = Precomp(*[IntRow(*row) for row in precomp])
    out = Taps()
    lib.osd_pmd_seed_engine(mm, Vector(*p), entry, pc, out)
    return [[(out[0][f][k][0], out[0][f][k][1]) for k in range(NTAPS)] for f in range(NFILT)]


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
                pc = [int(x) for x in w[19:19 + 2 * NTAPS]]
                v["precomp"] = [(pc[2 * k], pc[2 * k + 1]) for k in range(NTAPS)]
                v["load"] = None
                cases.append(v)
            elif w[0] == "NOLOAD":
                cases[-1]["load"] = "none"
            elif w[0] == "LOAD":
                t = [int(x) for x in w[7:]]
                cases[-1]["after"] = int(w[3])
                cases[-1]["epoch"] = int(w[5])
                cases[-1]["load"] = [[(t[2 * (f * NTAPS + k)], t[2 * (f * NTAPS + k) + 1])
                                      for k in range(NTAPS)] for f in range(NFILT)]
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
        entry = 0 if v["weak"] else min(v["tau"], TABLE_LAST)
        m = seed_matrix(v["conf"], v["a"], v["b"])
        expected = model_taps(lib, m, v["p"], entry, v["precomp"])
        problems = []
        if v["load"] in (None, "none"):
            problems.append("no tap load within the wait")
        else:
            if v["after"] != HOV_OWN_JOB_LAT:
                problems.append("load %d cycles after hov.valid, expected %d" %
                                (v["after"], HOV_OWN_JOB_LAT))
            if epoch is not None and v["epoch"] != (epoch + 1) % EPOCH_MOD:
                problems.append("epoch %d after %d" % (v["epoch"], epoch))
            epoch = v["epoch"]
            wrong = [(f, k, v["load"][f][k], expected[f][k]) for f in range(NFILT)
                     for k in range(NTAPS) if v["load"][f][k] != expected[f][k]]
            if wrong:
                f, k, seen, exp = wrong[0]
                problems.append("%d of 36 taps differ, first filter %d tap %d seen %s expected %s"
                                % (len(wrong), f, k, seen, exp))
        if problems:
            failed += 1
            print("FAIL %s: entry %d p %s | %s" % (v["label"], entry, v["p"], "; ".join(problems)))
        else:
            print("pass %s: entry %d" % (v["label"], entry))
    print("tap PMD seed: %d of %d cases passed" % (len(cases) - failed, len(cases)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
