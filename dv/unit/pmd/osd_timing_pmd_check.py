#!/usr/bin/env python3
# =============================================================================
# osd_timing_pmd_check.py : PMD estimate against the reference model
# =============================================================================
"""Usage: osd_timing_pmd_check.py P MODEL_LIB LOG"""

import ctypes
import math
import sys

T_CLK_DONE = {64: 40, 8: 39}
T_PMD_DONE = 70
TABLE_LAST = 128
UNIT = 16384
# Either verdict is accepted this close to the threshold, because the RTL
# compares a four-iteration CORDIC magnitude of the normalized determinant.
LINE_BAND = 0.02
# CORDIC residue of about 0.45 degree on theta and on each angle of p, and
# the rounding of pmd_tau and of the components
TAU_TOL = 2  # LSB of 2^-8 symbol
ANGLE_TOL_DEG = 1.5
NORM_TOL = 0.02

Cplx4 = (ctypes.c_double * 2) * 4
Vec3 = ctypes.c_double * 3


def line_components(cycles, p):
    """C0 to C3 of the clock line from the window's samples.

    Sample k of a cycle pairs with k + 1, for k = 0 to P - 1.
    """
    rxx = ryy = 0.0
    qxx = qyy = 0.0
    rxy = qxy = 0j
    for x, y in cycles:
        for k in range(p):
            sign = -1.0 if k % 2 else 1.0
            rxx += sign * abs(x[k]) ** 2
            ryy += sign * abs(y[k]) ** 2
            qxx += sign * (x[k] * x[k + 1].conjugate()).real
            qyy += sign * (y[k] * y[k + 1].conjugate()).real
            rxy += sign * x[k] * y[k].conjugate()
            qxy += sign * x[k] * y[k + 1].conjugate()
    return [complex(rxx + ryy, qxx + qyy),
            complex(rxx - ryy, qxx - qyy),
            complex(2 * rxy.real, 2 * qxy.real),
            complex(-2 * rxy.imag, -2 * qxy.imag)]


def line_strength(cycles, line, p):
    """rho = sqrt(abs(Z)) / S over the window, with S the sample power."""
    power = sum(abs(x[k]) ** 2 + abs(y[k]) ** 2 for x, y in cycles for k in range(p))
    det = line[0] ** 2 - line[1] ** 2 - line[2] ** 2 - line[3] ** 2
    return math.sqrt(abs(det)) / power if power > 0 else 0.0


def model_estimate(lib, line, tau):
    arr = Cplx4(*[(ctypes.c_double * 2)(c.real, c.imag) for c in line])
    dgd = ctypes.c_double()
    pv = Vec3()
    lib.osd_pmd_estimate_exact(arr, ctypes.c_double(tau), ctypes.byref(dgd), pv)
    return dgd.value, [pv[0], pv[1], pv[2]]


def angle_deg(u, v):
    nu = math.sqrt(sum(a * a for a in u))
    nv = math.sqrt(sum(a * a for a in v))
    if nu == 0 or nv == 0:
        return 180.0
    c = sum(a * b for a, b in zip(u, v)) / (nu * nv)
    return math.degrees(math.acos(max(-1.0, min(1.0, c))))


def parse(path, p):
    ns = 2 * p
    bursts, starts, live, clks, pmds = {}, [], {}, [], []
    done = False
    with open(path) as log:
        for line in log:
            w = line.split()
            if not w:
                continue
            if w[0] == "burst":
                b = int(w[1])
                bursts[b] = dict(label=w[2], t0=int(w[3]), dgd=float(w[5]),
                                 psp=[float(w[6]), float(w[7]), float(w[8])], tau=float(w[9]),
                                 esn0=float(w[10]), mode=int(w[11]),
                                 model_weak=int(w[12]), line_min=int(w[13]) / 65536.0)
            elif w[0] == "start":
                starts.append((int(w[1]), int(w[2])))
            elif w[0] == "live":
                b = int(w[2])
                v = [int(a) for a in w[4:]]
                x = [complex(v[k], v[ns + k]) for k in range(ns)]
                y = [complex(v[2 * ns + k], v[3 * ns + k]) for k in range(ns)]
                live.setdefault(b, []).append((x, y))
            elif w[0] == "clk":
                clks.append([int(a) for a in w[1:]])
            elif w[0] == "pmd":
                pmds.append([int(a) for a in w[1:]])
            elif w[0] == "end":
                done = True
    return bursts, live, clks, pmds, done


def main():
    if len(sys.argv) != 4:
        print(__doc__)
        return 2
    p = int(sys.argv[1])
    lib = ctypes.CDLL(sys.argv[2])
    bursts, live, clks, pmds, done = parse(sys.argv[3], p)
    if not done:
        print("FAIL log incomplete")
        return 1
    failed = 0
    for b in sorted(bursts):
        v = bursts[b]
        t0 = v["t0"]
        ctx = b % 2
        problems = []
        clk = [c for c in clks if t0 < c[0] <= t0 + 2 * T_PMD_DONE]
        pmd = [c for c in pmds if t0 < c[0] <= t0 + 2 * T_PMD_DONE]
        if len(clk) != 1:
            problems.append("%d clock results" % len(clk))
            tau_rtl, weak_rtl = v["tau"], 0
        else:
            if clk[0][0] - t0 != T_CLK_DONE[p]:
                problems.append("clk_valid at t0 + %d" % (clk[0][0] - t0))
            tau_rtl, weak_rtl = clk[0][2] / 65536.0, clk[0][3]
        line = line_components(live.get(b, []), p)
        rho = line_strength(live.get(b, []), line, p)
        dgd_exp, pv_exp = model_estimate(lib, line, tau_rtl)
        tau_exp = min(TABLE_LAST, max(0, int(round(dgd_exp * 256.0))))
        reference = "model dgd %.4f p %s rho %.4f (truth dgd %.3f psp %s, model receiver weak %d)" % (
            dgd_exp, ["%.3f" % a for a in pv_exp], rho, v["dgd"], ["%.3f" % a for a in v["psp"]],
            v["model_weak"])
        if len(pmd) != 1:
            problems.append("%d PMD results" % len(pmd))
        else:
            cyc, pctx, ptau, p1, p2, p3, pweak = pmd[0]
            p_rtl = [p1 / UNIT, p2 / UNIT, p3 / UNIT]
            if cyc - t0 != T_PMD_DONE:
                problems.append("pmd_valid at t0 + %d" % (cyc - t0))
            if pctx != ctx:
                problems.append("pmd_ctx %d" % pctx)
            if pweak != weak_rtl:
                problems.append("pmd_weak %d with clk_weak %d" % (pweak, weak_rtl))
            if weak_rtl:
                if (ptau, p1, p2, p3) != (0, UNIT, 0, 0):
                    problems.append("fallback fields tau %d p %d %d %d" % (ptau, p1, p2, p3))
            else:
                if abs(ptau - tau_exp) > TAU_TOL:
                    problems.append("pmd_tau %d, model %d" % (ptau, tau_exp))
                norm = math.sqrt(sum(a * a for a in p_rtl))
                if abs(norm - 1.0) > NORM_TOL:
                    problems.append("abs(p) %.4f" % norm)
                # the direction of a vanishing vector line is undefined
                if tau_exp > TAU_TOL and angle_deg(p_rtl, pv_exp) > ANGLE_TOL_DEG:
                    problems.append("p %s off the model's by %.2f degree" % (
                        ["%.3f" % a for a in p_rtl], angle_deg(p_rtl, pv_exp)))
        # The verdict is judged on the window that the unit saw. The model
        # receiver's own verdict runs through its front end and its own
        # placed start, which this bench does not reproduce.
        line_min = v["line_min"]
        near = abs(rho / line_min - 1.0) < LINE_BAND
        if len(clk) == 1 and not near and weak_rtl != int(rho < line_min):
            problems.append("clk_weak %d, rho %.4f against %.4f" % (weak_rtl, rho, line_min))
        if problems:
            failed += 1
            print("FAIL %s: %s | %s" % (v["label"], "; ".join(problems), reference))
        else:
            print("pass %s: %s" % (v["label"], reference))
    print("timing PMD estimate: %d of %d bursts passed" % (len(bursts) - failed, len(bursts)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
