#!/usr/bin/env python3
# =============================================================================
# osd_tap_seed_check.py : seed engine buffers against the reference model
# =============================================================================
"""Usage: osd_tap_seed_check.py MODEL_LIB LOG"""

import ctypes
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tap_update"))
from osd_tap_pmd_check import NFILT, NTAPS, TABLE_LAST, model_taps  # noqa: E402

IDENTITY = (16384, 0)  # rotation pair without a stored offset
READY_AFTER = 15  # start to ready, cycles
TAP_MAX = 32767


def floor_shift(value, bits):
    return value >> bits


def signed(value, bits):
    """Codes are logged as they come out of the simulator, signed or not."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def expected_buffers(lib, v):
    """Model taps of both buffers, each path moved by its offset."""
    entry = min(v["tau"], TABLE_LAST) if v["filter"] else 0
    ref = model_taps(lib, v["m"], v["p"], entry, v["precomp"], IDENTITY)
    out = []
    for s in range(2):
        filters = []
        for f in range(NFILT):
            row = []
            for j in range(NTAPS):
                k = j - v["offset"][f]
                row.append(ref[s][f][k] if 0 <= k < NTAPS else (0, 0))
            filters.append(row)
        out.append(filters)
    return out


def over_limit(lib, v):
    """Taps of A and D above the positive limit before saturation."""
    entry = min(v["tau"], TABLE_LAST) if v["filter"] else 0
    ta = (ctypes.c_int * 3)()
    td = (ctypes.c_int * 3)()
    lib.osd_pmd_table_entry(entry, ta, td)
    fa = [ta[abs(j)] for j in range(-2, 3)]
    fd = [-td[-j] if j < 0 else td[j] for j in range(-2, 3)]
    count = 0
    for k in range(NTAPS):
        for part in range(2):
            sa = sd = 0
            for j in range(-2, 3):
                if 0 <= k - j < NTAPS:
                    sa += fa[j + 2] * v["precomp"][k - j][part]
                    sd += fd[j + 2] * v["precomp"][k - j][part]
            count += (floor_shift(sa, 14) > TAP_MAX) + (floor_shift(sd, 14) > TAP_MAX)
    return count


def parse(path):
    cases = []
    with open(path) as log:
        for line in log:
            w = line.split()
            if not w:
                continue
            if w[0] == "CASE":
                v = dict(label=w[1], tau=int(w[3]), filter=int(w[5]),
                         p=(int(w[7]), int(w[8]), int(w[9])),
                         offset=[int(x) for x in w[11:11 + NFILT]], bufs={})
                at = 12 + NFILT
                m = [signed(int(x), 16) for x in w[at:at + 8]]
                v["m"] = [(m[2 * i], m[2 * i + 1]) for i in range(4)]
                pc = [signed(int(x), 16) for x in w[at + 9:at + 9 + 2 * NTAPS]]
                v["precomp"] = [(pc[2 * k], pc[2 * k + 1]) for k in range(NTAPS)]
                cases.append(v)
            elif w[0] == "READY":
                cases[-1]["ready"] = int(w[2])
            elif w[0] == "BUF":
                values = [signed(int(x), 24) for x in w[3:]]
                half = NFILT * NTAPS * 2
                bufs = []
                for s in range(2):
                    part = values[s * half:(s + 1) * half]
                    bufs.append([[(part[2 * (f * NTAPS + k)], part[2 * (f * NTAPS + k) + 1])
                                  for k in range(NTAPS)] for f in range(NFILT)])
                cases[-1]["bufs"][w[2]] = bufs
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
    saturating = 0
    for v in cases:
        problems = []
        if v.get("ready") != READY_AFTER:
            problems.append("ready %s cycles after the start, expected %d" %
                            (v.get("ready"), READY_AFTER))
        want = expected_buffers(lib, v)
        saturating += over_limit(lib, v)
        for when in ("ready", "held"):
            seen = v["bufs"].get(when)
            if seen is None:
                problems.append("no buffers at %s" % when)
                continue
            for s, name in enumerate(("plus", "minus")):
                wrong = [(f, k, (seen[s][f][k][0] >> 8, seen[s][f][k][1] >> 8), want[s][f][k])
                         for f in range(NFILT) for k in range(NTAPS)
                         if (seen[s][f][k][0] >> 8, seen[s][f][k][1] >> 8) != want[s][f][k]]
                if wrong:
                    f, k, got, exp = wrong[0]
                    problems.append("%s %s: %d of 36 taps differ, first filter %d tap %d seen %s "
                                    "expected %s" % (name, when, len(wrong), f, k, got, exp))
        if problems:
            failed += 1
            print("FAIL %s: offsets %s | %s" % (v["label"], v["offset"], "; ".join(problems)))
        else:
            print("pass %s: offsets %s" % (v["label"], v["offset"]))
    # the full-scale cases must reach the positive limit of A or D
    if saturating == 0:
        failed += 1
        print("FAIL no case drives A or D above the positive limit")
    print("FIGURE taps of A and D above the positive limit: %d" % saturating)
    print("tap seed engine: %d of %d cases passed" % (len(cases) - failed, len(cases)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
