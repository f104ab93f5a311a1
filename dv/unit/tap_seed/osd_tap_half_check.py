#!/usr/bin/env python3
# =============================================================================
# osd_tap_half_check.py : handover buffer against the age of the decision
# =============================================================================
"""Usage: osd_tap_half_check.py MODEL_LIB LOG"""

import ctypes
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tap_update"))
from osd_tap_pmd_check import NFILT, NTAPS, model_taps, s16, seed_matrix  # noqa: E402

IDENTITY = (16384, 0)  # rotation pair without a stored offset
HOV_SEED_LAT = 13  # hov.valid to the handover load
CHOICE_AFTER = HOV_SEED_LAT - 1  # hov.valid to the choice of the buffer
PENDING = 4  # a decision counts in its own cycle and the 4 cycles after it
WINDOW = 60
TAU = 128
STATE = (0, 16384, 0)


def parse(path):
    cases, loads, decided, hov = [], [], [], []
    with open(path) as log:
        for line in log:
            w = line.split()
            if not w:
                continue
            if w[0] == "CASE":
                pc = [s16(int(x)) for x in w[15:15 + 2 * NTAPS]]
                cases.append(dict(label=w[1], start=int(w[3]), lead=int(w[5]),
                                  shift=int(w[7]), a=(int(w[9]), int(w[10])),
                                  b=(int(w[12]), int(w[13])),
                                  precomp=[(pc[2 * k], pc[2 * k + 1]) for k in range(NTAPS)]))
            elif w[0] == "LOAD":
                t = [s16(int(x)) for x in w[5:]]
                taps = [[(t[2 * (f * NTAPS + k)], t[2 * (f * NTAPS + k) + 1])
                         for k in range(NTAPS)] for f in range(NFILT)]
                loads.append((int(w[1]), taps))
            elif w[0] == "DECIDED":
                decided.append((int(w[1]), int(w[3])))
            elif w[0] == "HOV":
                hov.append(int(w[1]))
            elif w[0] == "END":
                cases.append(None)
    return cases, loads, decided, hov


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    lib = ctypes.CDLL(sys.argv[1])
    cases, loads, decided, hov = parse(sys.argv[2])
    if not cases or cases[-1] is not None:
        print("FAIL log incomplete")
        return 1
    cases = cases[:-1]
    failed = 0
    for v in cases:
        lo, hi = v["start"], v["start"] + WINDOW
        mine_dec = [d for d in decided if lo < d[0] <= hi]
        mine_hov = [t for t in hov if lo < t <= hi]
        problems = []
        if len(mine_dec) != 1 or len(mine_hov) != 1:
            problems.append("%d decisions and %d handovers" % (len(mine_dec), len(mine_hov)))
        else:
            d_cycle, d_shift = mine_dec[0]
            choice = mine_hov[0] + CHOICE_AFTER
            if d_shift != v["shift"]:
                problems.append("decided shift %+d, the half of constant power %+d" %
                                (d_shift, v["shift"]))
            minus = d_shift != 0 and 0 <= choice - d_cycle <= PENDING
            ref = model_taps(lib, seed_matrix(1, v["a"], v["b"]), STATE, TAU, v["precomp"], IDENTITY)
            if ref[0] == ref[1]:
                problems.append("plus and minus seeds are equal, the case cannot tell them apart")
            want = ref[1] if minus else ref[0]
            at = mine_hov[0] + HOV_SEED_LAT
            seen = [taps for t, taps in loads if t == at]
            if not seen:
                problems.append("no load at hov.valid + %d" % HOV_SEED_LAT)
            elif seen[0] != want:
                other = ref[0] if minus else ref[1]
                problems.append("%s buffer expected (decision %d cycles before the choice), "
                                "loaded %s" % ("minus" if minus else "plus", choice - d_cycle,
                                              "the other buffer" if seen[0] == other else
                                              "neither buffer"))
            v["note"] = "decision %d cycles before the choice, %s" % (
                choice - d_cycle, "minus" if minus else "plus")
        if problems:
            failed += 1
            print("FAIL %s: %s" % (v["label"], "; ".join(problems)))
        else:
            print("pass %s: %s" % (v["label"], v["note"]))
    print("tap half choice: %d of %d cases passed" % (len(cases) - failed, len(cases)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
