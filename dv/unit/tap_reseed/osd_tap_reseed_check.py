#!/usr/bin/env python3
# =============================================================================
# osd_tap_reseed_check.py : centred re-seed paths against the seed offsets
# =============================================================================
"""Usage: osd_tap_reseed_check.py MODEL_LIB LOG"""

import ctypes
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tap_update"))
from osd_tap_pmd_check import NFILT, NTAPS, model_taps, seed_matrix  # noqa: E402
from osd_tap_update_check import dc_codes, matched_rows  # noqa: E402

IDENTITY = (16384, 0)  # rotation pair without a stored offset
NO_PMD = (0, 0, 0)
CENTRE = 4
QUIET_ENERGY = 1024  # below it a path has no reliable centre
MOVE_LIMIT = 2
RESEEDS = 3
EPOCH_MOD = 16
# The matching CORDIC turns each source row by about 0.03 degrees at most,
# and the cut of the correlations adds sqrt(2) / abs(c) radians.
CORDIC_RAD = np.radians(0.03)
TAP_LSB = 2


# -----------------------------------------------------------------------------
# Section rules
# -----------------------------------------------------------------------------
def tap_energy(path):
    return [(re >> 4) ** 2 + (im >> 4) ** 2 for re, im in path]


def energy_offsets(taps):
    """Energy offset of each path, M / E rounded to whole taps and limited."""
    out = []
    for f in range(NFILT):
        e = tap_energy(taps[f])
        total = sum(e)
        moment = sum((k - CENTRE) * e[k] for k in range(NTAPS))
        if total < QUIET_ENERGY:
            out.append(0)
        elif 2 * moment >= 3 * total:
            out.append(2)
        elif 2 * moment >= total:
            out.append(1)
        elif 2 * moment <= -3 * total:
            out.append(-2)
        elif 2 * moment <= -total:
            out.append(-1)
        else:
            out.append(0)
    return out


def moved(taps, offsets):
    """Tap k of filter f written at tap k + o_f, the emptied taps zero."""
    return [[taps[f][k - offsets[f]] if 0 <= k - offsets[f] < NTAPS else (0, 0)
             for k in range(NTAPS)] for f in range(NFILT)]


def as_arrays(taps):
    return {"re": np.array([[t[0] for t in row] for row in taps]),
            "im": np.array([[t[1] for t in row] for row in taps])}


def jones_rows(rows):
    return [(int(round(v.real)), int(round(v.imag))) for v in np.asarray(rows).reshape(4)]


def best_move(seen, reference, f):
    """Move of one path that fits the reference best, for the report."""
    def error(o):
        return sum(abs(complex(*seen[f][k]) - complex(*(reference[f][k - o] if 0 <= k - o < NTAPS
                                                          else (0, 0)))) for k in range(NTAPS))
    return min(range(-MOVE_LIMIT, MOVE_LIMIT + 1), key=error)


# -----------------------------------------------------------------------------
# Log
# -----------------------------------------------------------------------------
def parse(path):
    cases = []
    with open(path) as log:
        for line in log:
            w = line.split()
            if not w:
                continue
            if w[0] == "CASE":
                pc = [int(x) for x in w[15:15 + 2 * NTAPS]]
                cases.append(dict(label=w[1], start=int(w[3]),
                                  seed=((int(w[5]), int(w[6])), (int(w[7]), int(w[8]))),
                                  source=((int(w[10]), int(w[11])), (int(w[12]), int(w[13]))),
                                  precomp=[(pc[2 * k], pc[2 * k + 1]) for k in range(NTAPS)],
                                  loads=[], faults=[], healthy=[], timeouts=[]))
            elif w[0] == "LOAD":
                t = [int(x) for x in w[7:]]
                taps = [[(t[2 * (f * NTAPS + k)], t[2 * (f * NTAPS + k) + 1])
                         for k in range(NTAPS)] for f in range(NFILT)]
                cases[-1]["loads"].append(dict(cycle=int(w[1]), epoch=int(w[3]),
                                               reseed=int(w[5]), taps=taps))
            elif w[0] == "FAULT":
                cases[-1]["faults"].append(int(w[1]))
            elif w[0] == "HEALTHY":
                cases[-1]["healthy"].append((int(w[1]), int(w[1]) + int(w[2]) - 1))
            elif w[0] == "TIMEOUT":
                cases[-1]["timeouts"].append(" ".join(w[1:]))
            elif w[0] == "END":
                cases.append(None)
    return cases


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def exact(problems, name, seen, want):
    wrong = [(f, k) for f in range(NFILT) for k in range(NTAPS) if seen[f][k] != want[f][k]]
    if wrong:
        f, k = wrong[0]
        problems.append("%s: %d of 36 taps differ, first filter %d tap %d seen %s expected %s" %
                        (name, len(wrong), f, k, seen[f][k], want[f][k]))


def check_case(lib, v):
    problems = list("load timeout at %s" % t for t in v["timeouts"])
    loads = v["loads"]
    if [x["reseed"] for x in loads] != [0] + [1] * RESEEDS:
        return problems + ["loads %s, expected a handover load and %d re-seeds" %
                           ([x["reseed"] for x in loads], RESEEDS)], None
    for before, after in zip(loads, loads[1:]):
        if after["epoch"] != (before["epoch"] + 1) % EPOCH_MOD:
            problems.append("epoch %d after %d" % (after["epoch"], before["epoch"]))
    # the healthy controls lie between a fault and the load of its re-seed
    for first, last in v["healthy"]:
        fault = max([x for x in v["faults"] if x < first], default=None)
        load = min([x["cycle"] for x in loads if fault is not None and x["cycle"] > fault],
                   default=None)
        if load is None or last >= load:
            problems.append("healthy controls at %d to %d outside a re-seed" % (first, last))

    # handover seed, then two re-seeds without a stored response
    p0 = sum(complex(*t) for t in v["precomp"])
    seed_m = seed_matrix(1, *v["seed"])
    source_m = seed_matrix(1, *v["source"])
    handover = model_taps(lib, seed_m, NO_PMD, 0, v["precomp"], IDENTITY)[0]
    centred = model_taps(lib, source_m, NO_PMD, 0, v["precomp"], IDENTITY)[0]
    exact(problems, "handover seed", loads[0]["taps"], handover)
    exact(problems, "re-seed 1, no stored response", loads[1]["taps"], centred)
    exact(problems, "re-seed 2, no stored response", loads[2]["taps"], centred)

    # third re-seed: matched source, each path moved by its learned offset
    seed_offsets = energy_offsets(loads[0]["taps"])
    healthy_offsets = energy_offsets(loads[2]["taps"])
    moves = [max(-MOVE_LIMIT, min(MOVE_LIMIT, e - e0))
             for e, e0 in zip(healthy_offsets, seed_offsets)]
    h = dc_codes(as_arrays(loads[2]["taps"]))
    m = np.array([[complex(*source_m[2 * r + c]) for c in range(2)] for r in range(2)])
    rows, order, _, kept = matched_rows(h, m, p0)
    want = moved(model_taps(lib, jones_rows(rows), NO_PMD, 0, v["precomp"], IDENTITY)[0], moves)
    seen = loads[3]["taps"]
    for f in range(NFILT):
        angle = CORDIC_RAD + np.sqrt(2) / max(kept[f // 2], 1e-9)
        for k in range(NTAPS):
            limit = TAP_LSB + angle * abs(complex(*want[f][k]))
            if abs(complex(*seen[f][k]) - complex(*want[f][k])) > limit:
                problems.append("re-seed 3, filter %d tap %d seen %s expected %s within %.1f, "
                                "path moved by %+d, expected %+d" %
                                (f, k, seen[f][k], want[f][k], limit,
                                 best_move(seen, moved(want, [-o for o in moves]), f), moves[f]))
                break
    if order != [0, 1]:
        problems.append("matched rows exchanged, the case expects the source order")
    visible = [f for f in range(NFILT)
               if sum(tap_energy(want[f])) >= QUIET_ENERGY and abs(moves[f]) < MOVE_LIMIT]
    return problems, dict(seed=seed_offsets, healthy=healthy_offsets, moves=moves,
                          visible=visible)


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
    seed_values = {f: set() for f in range(NFILT)}
    for v in cases:
        problems, offsets = check_case(lib, v)
        if offsets:
            for f in offsets["visible"]:
                seed_values[f].add(offsets["seed"][f])
            note = "seed offsets %s, healthy %s, moves %s" % (offsets["seed"], offsets["healthy"],
                                                             offsets["moves"])
        else:
            note = "no offsets"
        if problems:
            failed += 1
            print("FAIL %s: %s | %s" % (v["label"], note, "; ".join(problems)))
        else:
            print("pass %s: %s" % (v["label"], note))

    # Each filter needs two seed offsets on paths with energy and a move
    # inside the limit, so a record of the seed offsets that is never written
    # is caught whatever value it holds.
    narrow = [f for f in range(NFILT) if len(seed_values[f]) < 2]
    if narrow:
        print("FAIL filters %s see one seed offset on their moved paths" % narrow)
    else:
        print("pass every filter sees two seed offsets on its moved paths")
    failed += 1 if narrow else 0
    print("%d passed, %d failed" % (len(cases) + 1 - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
