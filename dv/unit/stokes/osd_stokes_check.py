#!/usr/bin/env python3
# =============================================================================
# osd_stokes_check.py : Stokes estimator results against NumPy eigh
# =============================================================================
"""Usage: osd_stokes_check.py solver JOBS LOG | unit P LOG"""

import sys
from collections import defaultdict

import numpy as np

# -----------------------------------------------------------------------------
# Bounds of the specification
# -----------------------------------------------------------------------------
NORMAL_DEG = 0.5
UNITARY_LSB = 8
RATIO_TOL = 0.004
PDL_DB = 0.02
ONE = 16384
SOLVER_LATENCY = 118
FIRST_ENGINE_LAST = 50   # a payload job is in the front or first engine up to here
HANDOVER = 51
SEED_STAGE = 94
INTERVAL = 49
BALL_LIMIT = 0xFFBE
CONF_MIN_RESET = 0xC800
POWER_MIN_RESET = 0x6000

passed = 0
failed = 0
group_counts = defaultdict(lambda: [0, 0])


def verdict(group, ok, case, stimulus="", expected="", seen=""):
    global passed, failed
    if ok:
        passed += 1
        group_counts[group][0] += 1
    else:
        failed += 1
        group_counts[group][1] += 1
        print("FAIL %s: %s | stimulus %s | expected %s | seen %s" % (group, case, stimulus,
                                                                     expected, seen))


# -----------------------------------------------------------------------------
# Reference results from the moments
# -----------------------------------------------------------------------------
def cov_matrix(c):
    c11, c22, c33, c12, c13, c23 = [float(v) for v in c]
    m = np.array([[c11, c12, c13], [c12, c22, c23], [c13, c23, c33]])
    for k in range(3):
        m[k, k] = max(m[k, k], 0.0)
    return m


def reference(mean, cov, conf_min, power_min):
    m = cov_matrix(cov)
    w, v = np.linalg.eigh(m)
    n = v[:, 0]
    seam = abs(n[0] + n[2]) < 0.03
    if n[0] + n[2] < 0:
        n = -n
    lam_min, lam_mid = w[0], w[1]
    if lam_mid <= 0 or lam_min >= lam_mid:
        ratio = 1.0
        ratio_code = 0xFFFF
    else:
        ratio = lam_min / lam_mid
        ratio_code = int(np.floor(65536 * ratio))
    lam_max = w[2]
    if lam_max <= 0 or lam_mid >= lam_max:
        spread = 1.0
        spread_code = 0xFFFF
    else:
        spread = lam_mid / lam_max
        spread_code = int(np.floor(65536 * spread))
    mean0 = float(mean[0])
    not_line = spread_code >= conf_min
    not_point = 65536 * lam_max >= power_min * mean0 * mean0
    not_ball = ratio_code < BALL_LIMIT
    confident = not_line and not_point and not_ball
    near = (abs(spread * 65536 - conf_min) <= RATIO_TOL * 65536 or
            abs(ratio * 65536 - BALL_LIMIT) <= RATIO_TOL * 65536 or
            abs(65536 * lam_max - power_min * mean0 * mean0) <= 0.01 * 65536 * mean0 * mean0)
    r = np.sqrt(float(mean[1])**2 + float(mean[2])**2 + float(mean[3])**2) / mean0 \
        if mean0 > 0 else 1.0
    pdl = 0x7FFF if r >= 65535 / 65536 else 10 * np.log10((1 + r) / (1 - r)) * 256
    return dict(normal=n, seam=seam, ratio=ratio, confident=confident, near=near, pdl=pdl,
                eig=w)


def seed_of(n):
    a = np.sqrt((1 + n[0]) / 2)
    b = (n[1] - 1j * n[2]) / np.sqrt(2 * (1 + n[0]))
    return a, b


def angle_deg(u, v):
    c = np.dot(u, v) / (np.linalg.norm(u) * np.linalg.norm(v))
    return np.degrees(np.arccos(np.clip(c, -1, 1)))


def check_result(group, case, stim, mean, cov, conf_min, power_min, res):
    """res: dict with a, b (complex codes), confident, ratio, pdl, normal (codes or None)."""
    ref = reference(mean, cov, conf_min, power_min)
    a, b = res["a"], res["b"]

    # confidence
    if not ref["near"]:
        verdict(group, res["confident"] == ref["confident"], case + " confidence", stim,
                int(ref["confident"]), res["confident"])

    # ratio and PDL, bound on confident results
    if res["confident"] and ref["confident"]:
        if ref["ratio"] < 1.0:
            verdict(group, abs(res["ratio"] / 65536 - ref["ratio"]) <= RATIO_TOL,
                    case + " conf_ratio", stim, "%.4f" % ref["ratio"],
                    "%.4f" % (res["ratio"] / 65536))
        if ref["pdl"] == 0x7FFF:
            verdict(group, res["pdl"] == 0x7FFF, case + " pdl", stim, "0x7FFF", res["pdl"])
        else:
            verdict(group, abs(res["pdl"] - ref["pdl"]) <= PDL_DB * 256, case + " pdl", stim,
                    "%.3f dB" % (ref["pdl"] / 256), "%.3f dB" % (res["pdl"] / 256))

    # unitary within the bound, every result
    norm2 = abs(a)**2 + abs(b)**2
    verdict(group, abs(norm2 - ONE * ONE) <= UNITARY_LSB * ONE, case + " unitary", stim,
            "|a|^2+|b|^2-1 within 8 LSB", "%.2f LSB" % ((norm2 - ONE * ONE) / ONE))

    if not res["confident"]:
        verdict(group, a == ONE and b == 0, case + " identity seed", stim, "a=1 b=0",
                "a=%s b=%s" % (a, b))
        return None

    if not ref["confident"]:
        return None

    # normal against eigh, sign free on the seam
    n_ref = ref["normal"]
    if res["normal"] is not None:
        n_hw = np.array(res["normal"], dtype=float) / ONE
        err = angle_deg(n_hw, n_ref)
        if ref["seam"]:
            err = min(err, angle_deg(n_hw, -n_ref))
            if angle_deg(n_hw, -n_ref) < angle_deg(n_hw, n_ref):
                n_ref = -n_ref
        verdict(group, err <= NORMAL_DEG, case + " normal", stim,
                "(%.4f %.4f %.4f)" % tuple(n_ref), "(%.4f %.4f %.4f) %.3f deg" % (*n_hw, err))
    elif ref["seam"]:
        s_hw = seed_normal(a, b)
        if angle_deg(s_hw, -n_ref) < angle_deg(s_hw, n_ref):
            n_ref = -n_ref

    # the polarization picked by the seed row (a, b) lies at the normal
    s_hw = seed_normal(a, b)
    err = angle_deg(s_hw, n_ref)
    verdict(group, err <= NORMAL_DEG, case + " seed normal", stim,
            "(%.4f %.4f %.4f)" % tuple(n_ref), "(%.4f %.4f %.4f) %.3f deg" % (*s_hw, err))

    # seed form a = sqrt((1 + n1) / 2), b = (n2 - j n3) / sqrt(2 (1 + n1))
    a_ref, b_ref = seed_of(n_ref)
    dist = np.hypot(abs(a / ONE - a_ref), abs(b / ONE - b_ref))
    limit = np.radians(NORMAL_DEG) / (2 * max(np.sqrt((1 + n_ref[0]) / 2), 0.35)) + 8 / ONE
    verdict(group, dist <= limit, case + " seed form", stim,
            "a=%.4f%+.4fj b=%.4f%+.4fj" % (a_ref.real, 0.0, b_ref.real, b_ref.imag),
            "a=%.4f%+.4fj b=%.4f%+.4fj" % (a.real / ONE, a.imag / ONE, b.real / ONE,
                                          b.imag / ONE))
    return (a / ONE, b / ONE, n_ref)


def seed_normal(a, b):
    s1 = abs(a)**2 - abs(b)**2
    p = np.conj(a) * b
    v = np.array([s1, 2 * p.real, -2 * p.imag], dtype=float)
    return v / np.linalg.norm(v)


# -----------------------------------------------------------------------------
# Job admission by the rules of the section
# -----------------------------------------------------------------------------
def admission(offers, resets, idle_seen=None):
    """offers: (cycle, kind, key) in offer order. Returns the expected idle
    (1, 0 or None when either is legal) and result (yes, no, either) by key.
    An offer at the edge of the interval or of the handover takes the idle
    flag the design showed, where it is known."""
    idle_expect = {}
    result = {}
    taken = []
    last_reset = None
    for cycle, kind, key in offers:
        for r in resets:
            if r <= cycle and (last_reset is None or r > last_reset):
                last_reset = r
                taken = []
        ages = [cycle - c for c, _, _ in taken]
        if kind == 0:
            idle_expect[key] = None
            taken.append((cycle, kind, key))
            result[key] = "yes"
            # drop the payload jobs still in the front or the first engine
            for c, k2, key2 in taken:
                if k2 == 1 and result[key2] != "no":
                    delta = cycle - c
                    if delta + 2 <= FIRST_ENGINE_LAST:
                        result[key2] = "no"
                    elif delta + 2 <= HANDOVER + 1:
                        result[key2] = "either"
            continue
        youngest = min(ages) if ages else None
        if youngest is None or youngest >= HANDOVER + 1:
            idle = 1
        elif youngest < INTERVAL:
            idle = 0
        else:
            idle = None
        idle_expect[key] = idle
        accept = idle
        if accept is None:
            accept = idle_seen.get(key, 1) if idle_seen is not None else 1
        if accept:
            taken.append((cycle, kind, key))
            result[key] = "yes"
        else:
            result[key] = "no"
    for cycle, kind, key in offers:
        if any(cycle < r <= cycle + SOLVER_LATENCY for r in resets):
            result[key] = "no"
    return idle_expect, result


# -----------------------------------------------------------------------------
# Solver alone
# -----------------------------------------------------------------------------
def check_solver(jobs_path, log_path):
    jobs = []
    for line in open(jobs_path):
        f = line.split()
        if f and f[0] == "job":
            jobs.append(dict(group=f[1], kind=int(f[3]), ctx=int(f[4]), conf_min=int(f[5]),
                             power_min=int(f[6]), mean=[int(v) for v in f[7:11]],
                             cov=[int(v) for v in f[11:17]]))
    offers = {}
    outs = []
    resets = []
    end = None
    for line in open(log_path):
        f = line.split()
        if f[0] == "in":
            offers[int(f[2])] = (int(f[1]), int(f[3]))
        elif f[0] == "out":
            v = [int(x) for x in f[1:]]
            outs.append(v)
        elif f[0] == "rst":
            resets.append(int(f[1]))
        elif f[0] == "end":
            end = int(f[1])
    verdict("solver", end is not None, "run completed", "", "end line", "none")
    verdict("solver", len(offers) == len(jobs), "every job offered", "",
            len(jobs), len(offers))

    in_cycles = sorted((c, tag) for tag, (c, _) in offers.items())
    by_tag = defaultdict(list)
    for v in outs:
        by_tag[v[1]].append(v)

    idle_expect, expected = admission(
        [(c, jobs[tag]["kind"], tag) for c, tag in in_cycles], resets,
        {tag: idle for tag, (_, idle) in offers.items()})

    sweeps = defaultdict(list)
    for tag, job in enumerate(jobs):
        if tag not in offers:
            continue
        cycle, idle = offers[tag]
        group = job["group"]
        stim = "job %d %s" % (tag, "payload" if job["kind"] else "preamble")

        # idle flag against the interval of the first engine
        if job["kind"] == 1 and idle_expect[tag] is not None:
            verdict(group, idle == idle_expect[tag], "idle", stim, idle_expect[tag], idle)

        expect = expected[tag]
        seen = by_tag.get(tag, [])
        if expect == "no":
            verdict(group, not seen, "no result", stim + " idle=%d" % idle, "none",
                    "%d results" % len(seen))
            continue
        if expect == "either" and not seen:
            verdict(group, True, "dropped at the engine boundary", stim)
            continue
        if len(seen) != 1:
            verdict(group, False, "one result", stim + " idle=%d" % idle, 1, len(seen))
            continue
        v = seen[0]
        verdict(group, v[0] - cycle == SOLVER_LATENCY, "latency", stim, SOLVER_LATENCY,
                v[0] - cycle)
        verdict(group, v[2] == job["ctx"] and v[3] == job["kind"], "ctx and kind", stim,
                (job["ctx"], job["kind"]), (v[2], v[3]))
        res = dict(a=complex(v[4], v[5]), b=complex(v[6], v[7]), confident=v[8],
                   ratio=v[9], pdl=v[10], normal=v[11:14])
        # Thresholds are sampled when the seed stage starts, so they are the
        # ones of the latest job offered by then, often the next job's.
        seed_start = cycle + SEED_STAGE
        cfg_now = None
        for c2, t2 in in_cycles:
            if c2 <= seed_start:
                cfg_now = (jobs[t2]["conf_min"], jobs[t2]["power_min"])
        out = check_result(group, "job %d" % tag, stim, job["mean"], job["cov"],
                           cfg_now[0], cfg_now[1], res)
        if group.startswith("sweep"):
            sweeps[group].append(out)
        if group in ("line", "point", "line_direct", "point_direct", "ball"):
            verdict(group, v[8] == 0, "low confidence", stim, 0, v[8])
        if group == "conf_sample" and job["conf_min"] == 0xFFFF:
            delta = min(c2 - cycle for c2, _ in in_cycles if c2 > cycle)
            verdict(group, v[8] == int(delta <= SEED_STAGE), "thresholds of the job behind",
                    stim + " next job after %d cycles" % delta, int(delta <= SEED_STAGE), v[8])

    # stray results
    for tag, seen in by_tag.items():
        if tag >= len(jobs) or tag not in offers:
            verdict("solver", False, "result without a job", "tag %d" % tag, "none", len(seen))

    # seed continuity along each sweep
    for group, seq in sweeps.items():
        for k in range(1, len(seq)):
            if seq[k] is None or seq[k - 1] is None:
                verdict(group, False, "continuity step %d" % k, group, "confident", "missing")
                continue
            a0, b0, n0 = seq[k - 1]
            a1, b1, n1 = seq[k]
            ar0, br0 = seed_of(n0)
            ar1, br1 = seed_of(n1)
            ref_step = np.hypot(abs(ar1 - ar0), abs(br1 - br0))
            step = np.hypot(abs(a1 - a0), abs(b1 - b0))
            verdict(group, step <= 2 * ref_step + 0.004, "continuity step %d" % k, group,
                    "<= %.5f" % (2 * ref_step + 0.004), "%.5f" % step)


# -----------------------------------------------------------------------------
# Whole unit, moments from the logged live bus by the rules of the section
# -----------------------------------------------------------------------------
def f15(v):
    return v + (v >> 4) + (v >> 8) + (v >> 12)


def stokes_of(xr, xi, yr, yi):
    s0 = (xr * xr + xi * xi + yr * yr + yi * yi) >> 5
    s1 = (xr * xr + xi * xi - yr * yr - yi * yi) >> 5
    s2 = np.minimum((xr * yr + xi * yi) >> 4, 32767)
    s3 = (xr * yi - xi * yr) >> 4
    return s0, s1, s2, s3


def window_moments(p, cycles):
    """cycles: list of (valid, xr, xi, yr, yi) arrays of 2P samples."""
    lanes = 2 * p
    h = int(np.log2(lanes)) - 3
    bias = p + (1 << (h - 1))
    S = [0, 0, 0, 0]
    keys = [(1, 1), (2, 2), (3, 3), (1, 2), (1, 3), (2, 3)]
    Q = {k: 0 for k in keys}
    for valid, xr, xi, yr, yi in cycles:
        if not valid:
            continue
        s = stokes_of(xr.astype(np.int64), xi.astype(np.int64), yr.astype(np.int64),
                      yi.astype(np.int64))
        for k in range(4):
            S[k] += int(np.sum(s[k]))
        for (a, b) in keys:
            t = int(np.sum((s[a] * s[b]) >> 7))
            Q[(a, b)] += (t + bias) >> h
    mean = [f15(S[k] // lanes) >> 4 for k in range(4)]
    cov = []
    for (a, b) in keys:
        c = f15(Q[(a, b)]) - mean[a] * mean[b]
        cov.append(int(np.clip(c, -(2**31), 2**31 - 1)))
    # the moment formats of the solver ports
    mean[0] = int(np.clip(mean[0], 0, 65535))
    for k in range(1, 4):
        mean[k] = int(np.clip(mean[k], -32768, 32767))
    return mean, cov


def check_unit(p, log_path):
    moment_delay = 10 if p == 64 else 8    # last window cycle to solver input
    lat_pre = 14 + moment_delay + SOLVER_LATENCY   # acq.start (t0 + 2) to stk_valid
    lat_pay = moment_delay + SOLVER_LATENCY        # last payload window cycle to reseed
    live = {}
    starts = []
    stk = []
    reseeds = []
    thresholds = [(-1, CONF_MIN_RESET, POWER_MIN_RESET)]
    enable = [(-1, 1)]
    end = None
    for line in open(log_path):
        f = line.split()
        tag = f[0]
        if tag == "live":
            c = int(f[1])
            valid, active, lcycle, epoch = int(f[2]), int(f[3]), int(f[4]), int(f[5])
            vals = np.array([int(x) for x in f[6:]], dtype=np.int64).reshape(4, 2 * p)
            live[c] = (valid, active, lcycle, epoch, vals)
        elif tag == "start":
            starts.append((int(f[1]), int(f[2]), f[3]))
        elif tag == "stk":
            stk.append([int(x) for x in f[1:]])
        elif tag == "reseed":
            reseeds.append([int(x) for x in f[1:]])
        elif tag == "cfg":
            thresholds.append((int(f[1]), int(f[2]), int(f[3])))
        elif tag == "enable":
            enable.append((int(f[1]), int(f[2])))
        elif tag == "end":
            end = int(f[1])
    verdict("unit", end is not None, "run completed", "", "end line", "none")

    def enabled_at(cycle):
        now = enable[0][1]
        for c, v in enable:
            if c <= cycle:
                now = v
        return now

    def moments(first, count):
        cyc = []
        for c in range(first, first + count):
            if c not in live:
                return None
            valid, _, _, _, vals = live[c]
            cyc.append((valid, vals[0], vals[1], vals[2], vals[3]))
        return window_moments(p, cyc)

    def thresholds_at(result_cycle):
        """Thresholds in the register when the seed stage started."""
        seed_start = result_cycle - (SOLVER_LATENCY - SEED_STAGE)
        now = thresholds[0]
        for entry in thresholds:
            if entry[0] <= seed_start:
                now = entry
        return now[1], now[2]

    # payload windows by the rules of the section
    start_cycles = set(c for c, _, _ in starts)
    windows = []
    for c in sorted(live):
        _, active, lcycle, _, _ = live[c]
        if not active or lcycle < 46 or (lcycle - 32) % 15 != 14:
            continue
        first = c - 14
        whole = all(k in live and live[k][1] and live[k][2] == lcycle - (c - k)
                    for k in range(first, c + 1))
        # a start inside the window takes the accumulator
        whole = whole and all(enabled_at(k) for k in range(first - 1, c + 1))
        if whole and not any(first <= s <= c for s in start_cycles):
            windows.append(c)
    offers = [(s + 14 + moment_delay, 0, ("pre", s)) for s in start_cycles]
    offers += [(w + moment_delay, 1, ("pay", w)) for w in windows]
    offers.sort()
    _, expected = admission(offers, [])

    # preamble results
    used = set()
    for cycle, ctx, label in starts:
        group = "unit_" + label
        stim = "%s start at cycle %d ctx %d" % (label, cycle, ctx)
        hits = [r for r in stk if r[1] == ctx and cycle < r[0] <= cycle + 200 and r[0] not in used]
        if not hits:
            verdict(group, False, "preamble result", stim, "stk_valid", "none")
            continue
        r = hits[0]
        used.add(r[0])
        verdict(group, r[0] - cycle == lat_pre, "delivery cycle", stim,
                "t0 + %d" % (lat_pre + 2), "t0 + %d" % (r[0] - cycle + 2))
        verdict(group, r[0] - cycle + 2 <= 150, "deadline t0 + 150", stim, "<= 150",
                r[0] - cycle + 2)
        mo = moments(cycle, 15)
        if mo is None:
            verdict(group, False, "window logged", stim, "15 cycles", "missing")
            continue
        conf_min, power_min = thresholds_at(r[0])
        res = dict(a=complex(r[2], r[3]), b=complex(r[4], r[5]), confident=r[6], ratio=r[7],
                   pdl=r[8], normal=None)
        check_result(group, "preamble", stim, mo[0], mo[1], conf_min, power_min, res)
        if label in ("line", "point", "gate_power", "gate_line"):
            verdict(group, r[6] == 0, "low confidence", stim, 0, r[6])
        elif label == "lens":
            verdict(group, r[6] == 1, "confident", stim, 1, r[6])
    for r in stk:
        if r[0] not in used:
            verdict("unit", False, "preamble result without a job", "cycle %d" % r[0], "none",
                    "ctx %d" % r[1])

    # payload results
    solved = set()
    for r in reseeds:
        cycle, epoch, wcycle = r[0], r[1], r[2]
        stim = "reseed at cycle %d window end %d" % (cycle, wcycle)
        last = cycle - lat_pay
        verdict("unit_payload", last in live and live[last][1] and live[last][2] == wcycle,
                "result latency", stim, "live cycle %d at cycle %d" % (wcycle, last),
                live[last][2] if last in live else "none")
        verdict("unit_payload", wcycle >= 46 and (wcycle - 32) % 15 == 14, "window placement",
                stim, "32 + 15 w + 14", wcycle)
        verdict("unit_payload", expected.get(("pay", last)) in ("yes", "either"),
                "window solved", stim, expected.get(("pay", last), "no window"), "result")
        solved.add(last)
        first = last - 14
        if first in live:
            verdict("unit_payload", live[first][3] == epoch, "epoch", stim, live[first][3], epoch)
        mo = moments(first, 15)
        if mo is None:
            continue
        conf_min, power_min = thresholds_at(cycle)
        res = dict(a=complex(r[3], r[4]), b=complex(r[5], r[6]), confident=r[7], ratio=None,
                   pdl=None, normal=None)
        check_reseed(stim, mo, conf_min, power_min, res)
    for w in windows:
        if expected[("pay", w)] == "yes" and w not in solved:
            verdict("unit_payload", False, "window solved",
                    "window ending at cycle %d live cycle %d" % (w, live[w][2]), "result", "none")
    verdict("unit_payload", any(v == "yes" for k, v in expected.items() if k[0] == "pay"),
            "payload windows expected", "", ">= 1", 0)


def check_reseed(stim, mo, conf_min, power_min, res):
    ref = reference(mo[0], mo[1], conf_min, power_min)
    a, b = res["a"], res["b"]
    group = "unit_payload"
    if not ref["near"]:
        verdict(group, res["confident"] == ref["confident"], "confidence", stim,
                int(ref["confident"]), res["confident"])
    norm2 = abs(a)**2 + abs(b)**2
    verdict(group, abs(norm2 - ONE * ONE) <= UNITARY_LSB * ONE, "unitary", stim, "8 LSB",
            "%.2f LSB" % ((norm2 - ONE * ONE) / ONE))
    if not res["confident"]:
        verdict(group, a == ONE and b == 0, "identity seed", stim, "a=1 b=0", (a, b))
    elif ref["confident"]:
        n_ref = ref["normal"]
        s_hw = seed_normal(a, b)
        err = angle_deg(s_hw, n_ref)
        if ref["seam"]:
            err = min(err, angle_deg(s_hw, -n_ref))
        verdict(group, err <= NORMAL_DEG, "seed normal", stim, "(%.4f %.4f %.4f)" % tuple(n_ref),
                "%.3f deg" % err)


def main():
    if sys.argv[1] == "solver":
        check_solver(sys.argv[2], sys.argv[3])
    else:
        check_unit(int(sys.argv[2]), sys.argv[3])
    for group in sorted(group_counts):
        ok, bad = group_counts[group]
        print("GROUP %-20s %5d passed %3d failed" % (group, ok, bad))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
