#!/usr/bin/env python3
# =============================================================================
# osd_tap_update_check.py : tap update log against its section's rules
# =============================================================================
"""Usage: osd_tap_update_check.py P LOG [GRAD_LAT]"""

import sys
from collections import defaultdict

import numpy as np

HOV_SEED_LAT = 13
HOV_JOB_LAT = 17
FULL_SEED_LEAD = 9
GRAD_LAT = 7
ERR_AHEAD = 2
SCALE_ONE = 256
LAT_MIMO = 9
TRIAL_LOAD_LAT = 16
TRIAL_LOAD_GAP = 2
REPLAY_LEAD = 14
TRIAL_DECIDE = 33
TRIAL_CYCLES = 4
TRIAL_DECIDE_LAT = 7
IDENTITY = ((16384, 0), (0, 0), 1)
RESEED_HOLDOFF = 64
HEALTH_LAT = 9
RESEED_LAT = 34
PULSE_MARGIN = 8
SINGULAR_MIN = 0x1000
DIVERGE_MAX = 0xC000
CORDIC_DEG = 0.03
CORR_CUT = 13
ESTIMATE_LEAD = 200
TURN_SPAN = 40
TURN_LSB = 4
TURN_REL = 2e-3
T_PAYLOAD = 32
NTAPS = 9
RING_LOW = 157286
RING_HIGH = 367002
RING_R2 = (52429, 262144, 471859)
QAM_GROUPS = ("qam_handoff", "qam_gap", "qam_rde_only")
RESEED_GROUPS = ("qam_reseed", "qam_reseed_long")


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.groups = defaultdict(lambda: [0, 0])

    def __call__(self, group, ok, case, stimulus="", expected="", seen=""):
        if ok:
            self.passed += 1
            self.groups[group][0] += 1
        else:
            self.failed += 1
            self.groups[group][1] += 1
            print("FAIL %s: %s | stimulus %s | expected %s | seen %s" % (group, case, stimulus,
                                                                         expected, seen))


def floor_div(v, d):
    return v // d


def sat(v, bits):
    lim = 2 ** (bits - 1)
    return max(-lim, min(lim - 1, v))


def seed_taps(a, b, conf, precomp):
    """precomp: list of (re, im). Returns re[4][9], im[4][9] in tap codes."""
    if not conf:
        a, b = (16384, 0), (0, 0)
    m = [[a, b], [(-b[0], b[1]), (a[0], -a[1])]]
    re = np.zeros((4, NTAPS), dtype=np.int64)
    im = np.zeros((4, NTAPS), dtype=np.int64)
    for r in range(2):
        for c in range(2):
            f = 2 * r + c
            mr, mi = m[r][c]
            for k in range(NTAPS):
                pr, pi = precomp[k]
                re[f, k] = sat(floor_div(mr * pr - mi * pi, 2 ** 14), 16)
                im[f, k] = sat(floor_div(mr * pi + mi * pr, 2 ** 14), 16)
    return re, im


def parse(path):
    log = defaultdict(list)
    end = None
    for line in open(path):
        f = line.split()
        if not f:
            continue
        if f[0] == "load":
            v = [int(x) for x in f[1:]]
            log["load"].append(dict(cycle=v[0], epoch=v[1], reseed=v[2],
                                    re=np.array(v[3:39]).reshape(4, NTAPS),
                                    im=np.array(v[39:75]).reshape(4, NTAPS)))
        elif f[0] == "hov":
            log["hov"].append(dict(cycle=int(f[1]), epoch=int(f[2]),
                                   a=(int(f[3]), int(f[4])), b=(int(f[5]), int(f[6])),
                                   conf=int(f[7]), label=f[8], length=int(f[9]),
                                   pdl=int(f[10]) if len(f) > 10 else 0))
        elif f[0] == "cfg":
            v = [int(x) for x in f[1:]]
            log["cfg"].append(dict(cycle=v[0], dd=v[1], cma=v[2], dds=v[3], reseed=v[4],
                                   precomp=[(v[5 + 2 * k], v[6 + 2 * k]) for k in range(NTAPS)]))
        elif f[0] == "jones":
            v = [float(x) for x in f[1:]]
            j0 = np.array([[v[1] + 1j * v[2], v[3] + 1j * v[4]],
                           [v[5] + 1j * v[6], v[7] + 1j * v[8]]])
            log["jones"].append(dict(start=int(v[0]), j0=j0, rate=v[9]))
        elif f[0] in ("eq", "err"):
            v = [int(x) for x in f[1:]]
            log[f[0]].append(v[:4] if f[0] == "eq" else v[:3])
            log[f[0] + "_data"].append(v)
        elif f[0] == "x":
            v = [int(x) for x in f[1:]]
            log["x"].append(v)
        elif f[0] == "reg":
            log["reg"].append((int(f[1]), {f[k]: int(f[k + 1]) for k in range(2, len(f), 2)}))
        elif f[0] == "decided":
            log["decided"].append((int(f[1]), int(f[2])))
        elif f[0] == "replay":
            log["replay"].append([int(x) for x in f[1:]])
        elif f[0] == "trialstart":
            v = [int(x) for x in f[1:8]]
            pc = [int(x) for x in f[9:]]
            log["trialstart"].append(dict(cycle=v[0], tau=v[1], p=tuple(v[2:5]), weak=v[5],
                                          h=v[6], label=f[8],
                                          precomp=[(pc[2 * k], pc[2 * k + 1])
                                                   for k in range(NTAPS)]))
        elif f[0] == "trialseed":
            v = [int(x) for x in f[1:8]]
            pc = [int(x) for x in f[9:]]
            log["trialseed"].append(dict(cycle=v[0], a=(v[1], v[2]), b=(v[3], v[4]), conf=v[5],
                                         h=v[6], label=f[8],
                                         precomp=[(pc[2 * k], pc[2 * k + 1])
                                                  for k in range(NTAPS)]))
        elif f[0] == "tapdd":
            log["tapdd"].append((int(f[1]), int(f[2])))
        elif f[0] in ("hold", "reseed_alone", "reset", "stale", "stale_eq"):
            log[f[0]].append(int(f[1]))
        elif f[0] == "pulse":
            log["pulse"].append((int(f[1]), int(f[2])))
        elif f[0] == "estimate":
            log["estimate"].append([int(x) for x in f[1:]])
        elif f[0] == "end":
            end = int(f[1])
    annotate(log)
    return log, end


def annotate(log):
    """Handover load cycle and seed source of each burst. A handover that
    follows a full seed loads its buffer at hov.valid + 13 with the full
    seed's matrix and the pre-compensation of its job, otherwise it requests
    its own job and loads at + 17."""
    for k, h in enumerate(log["hov"]):
        full = [ts for ts in log["trialseed"]
                if h["cycle"] - FULL_SEED_LEAD <= ts["cycle"] < h["cycle"]]
        if full:
            ts = full[-1]
            h["load"] = h["cycle"] + HOV_SEED_LAT
            h["seed"] = (ts["a"], ts["b"], ts["conf"], ts["precomp"])
        else:
            h["load"] = h["cycle"] + HOV_JOB_LAT
            h["seed"] = (h["a"], h["b"], h["conf"], log["cfg"][k]["precomp"])


def trial_load_cycles(log):
    """Both trial loads of every trial start, plus buffer then minus buffer."""
    return {ts["cycle"] + TRIAL_LOAD_LAT + gap: ts for ts in log["trialstart"]
            for gap in (0, TRIAL_LOAD_GAP)}


def jones_at(j, t):
    phi = j["rate"] * (t - j["start"])
    c, s = np.cos(phi), np.sin(phi)
    return j["j0"] @ np.array([[c, -s], [s, c]])


def cursor(load):
    h = (load["re"] + 1j * load["im"]) / 8192.0
    main = h[:, 4] + 0.5 * (h[:, 3] + h[:, 5])
    return main.reshape(2, 2)


def crosstalk_db(g):
    p = np.abs(g) ** 2
    straight = (p[0, 1] + p[1, 0]) / max(p[0, 0] + p[1, 1], 1e-12)
    swapped = (p[0, 0] + p[1, 1]) / max(p[0, 1] + p[1, 0], 1e-12)
    return 10 * np.log10(max(min(straight, swapped), 1e-9)), \
        10 * np.log10(max(straight, 1e-9))


def rho(load):
    d = (load["re"] + 1j * load["im"]).sum(axis=1).reshape(2, 2) / 8192.0
    fro = np.sum(np.abs(d) ** 2)
    return 2 * abs(np.linalg.det(d)) / fro if fro > 0 else 0.0


def energy(load):
    return float(np.sum((load["re"] / 8192.0) ** 2 + (load["im"] / 8192.0) ** 2))


# -----------------------------------------------------------------------------
# Half-symbol trial
# -----------------------------------------------------------------------------
def decision_lanes(p, snap):
    return [l for l in range(p) if (l >= 3 if snap == 0 else l <= p - 5)]


def check_trials(tally, p, log, loads):
    load_at = {ld["cycle"]: ld for ld in loads}
    hovs = log["hov"]
    for st in log["trialstart"]:
        group = st["label"]
        stim = "%s trial start at %d, h = %+d, pmd_tau %d weak %d" % (
            group, st["cycle"], st["h"], st["tau"], st["weak"])
        trial_lds = []
        for gap, half in ((0, "plus"), (TRIAL_LOAD_GAP, "minus")):
            t_load = st["cycle"] + TRIAL_LOAD_LAT + gap
            before = [ld for ld in loads if ld["cycle"] < t_load]
            ld = load_at.get(t_load)
            want_epoch = (before[-1]["epoch"] + 1) % 16 if before else 1
            tally(group, ld is not None and ld["epoch"] == want_epoch,
                  "trial %s taps loaded %d cycles after trial.start with a new epoch" %
                  (half, TRIAL_LOAD_LAT + gap), stim,
                  "load at %d, epoch %d" % (t_load, want_epoch),
                  "none" if ld is None else "epoch %d" % ld["epoch"])
            trial_lds.append(ld)
            if ld is None:
                continue

            # identity matrix and table entry 0: both trial sets are the pre-compensation
            re, im = seed_taps(*IDENTITY, st["precomp"])
            diff = int(max(np.max(np.abs(re - ld["re"])), np.max(np.abs(im - ld["im"]))))
            tally(group, diff == 0, "trial %s taps are the pre-compensation (identity, "
                  "entry 0), no same-cycle step mixed in" % half, stim, "exact",
                  "largest difference %d" % diff)

        # the full seed makes no load of its own, and no write comes before the handover load
        nxt = [h for h in hovs if h["cycle"] > st["cycle"]]
        t_first = st["cycle"] + TRIAL_LOAD_LAT
        seed_load = nxt[0]["load"] if nxt else t_first
        between = [x["cycle"] for x in loads if t_first < x["cycle"] < seed_load and
                   x["cycle"] != t_first + TRIAL_LOAD_GAP]
        tally(group, not between, "older-epoch steps dropped after the trial loads, no load "
              "for the full seed", stim,
              "no write in %d..%d" % (t_first + 1, seed_load - 1), between[:4])

        # decision over the replay outputs of the trial epochs
        first = st["cycle"] + REPLAY_LEAD + LAT_MIMO
        replay = [r for r in log["replay"] if first <= r[0] < first + TRIAL_CYCLES]
        d = {0: 0, 1: 0}
        for r in replay:
            t, snap, shift, epoch = r[:4]
            ld = trial_lds[int(shift != 0)]
            if ld is None or epoch != ld["epoch"]:
                continue
            data = np.array(r[4:]).reshape(2, 2, p)
            for l in decision_lanes(p, snap):
                power = sum(int(data[pol, part, l]) ** 2 for pol in range(2) for part in range(2))
                d[int(shift != 0)] += abs(power - 2 ** 19)
        expect = st["h"] if d[1] < d[0] else 0
        when = first + TRIAL_CYCLES - 1 + TRIAL_DECIDE_LAT
        anywhere = [(t, v) for t, v in log["decided"]
                    if st["cycle"] < t <= st["cycle"] + TRIAL_DECIDE + 10]
        tally(group, anywhere == [(when, expect)] and when == st["cycle"] + TRIAL_DECIDE,
              "trial.decided once, 7 cycles after the last replay output (trial.start + 33), "
              "with the shift of the smaller sum", stim, "cycle %d, shift %+d (D_0 %d, D_h %d)" %
              (when, expect, d[0], d[1]), "%s" % anywhere)


# -----------------------------------------------------------------------------
# Re-seed row phase
# -----------------------------------------------------------------------------
def dc_codes(load):
    d = []
    for f in range(4):
        re, im = int(load["re"][f].sum()), int(load["im"][f].sum())
        d.append(complex(sat(re // 4, 16), sat(im // 4, 16)))
    return np.array(d).reshape(2, 2)


def healthy(load):
    d = dc_codes(load)
    x = d[0, 0] * d[1, 1] - d[0, 1] * d[1, 0]
    det2 = sat(int(x.real) // 1024, 16) ** 2 + sat(int(x.imag) // 1024, 16) ** 2
    f = min(int(np.sum(np.abs(d) ** 2)) // 1024, 65535)
    q = f * SINGULAR_MIN // 65536
    e = int(np.sum((load["re"] // 16) ** 2) + np.sum((load["im"] // 16) ** 2))
    return det2 >= f * q and e <= DIVERGE_MAX * 64


def source_matrix(b, est, t):
    """Re-seed source in use at cycle t, the newest estimate or the handover seed."""
    source = [e for e in est if e[0] < t]
    if source:
        a, c = complex(source[-1][2], source[-1][3]), complex(source[-1][4], source[-1][5])
    elif b["conf"]:
        a, c = complex(*b["a"]), complex(*b["b"])
    else:
        a, c = 16384, 0
    return np.array([[a, c], [-np.conj(c), np.conj(a)]])


def matched_rows(h, m, p0):
    """Rows of m ordered and phased to the DC codes h, as the matching CORDIC turns them."""
    corr = h @ m.conj().T
    short = np.vectorize(lambda z: complex(sat(int(np.floor(z.real)) >> CORR_CUT, 16),
                                           sat(int(np.floor(z.imag)) >> CORR_CUT, 16)))(corr)
    order = [0, 1]
    if abs(short[0, 1]) ** 2 + abs(short[1, 0]) ** 2 > abs(short[0, 0]) ** 2 + abs(short[1, 1]) ** 2:
        order = [1, 0]
    turn = [np.angle(corr[i, order[i]] * np.conj(p0)) for i in range(2)]
    kept = [abs(short[i, order[i]]) for i in range(2)]
    rows = np.array([m[order[i]] * np.exp(1j * turn[i]) for i in range(2)])
    return rows, order, turn, kept


def turned_fit(x, stored, in_burst, epoch, latest, m, p0):
    """Largest tap error of the re-seed x against each healthy tap set in use
    within TURN_SPAN cycles before latest, turned so that its DC response
    becomes P0 times the matched source, the best fit first."""
    if not stored:
        return None
    taps = x["re"] + 1j * x["im"]
    rows = matched_rows(dc_codes(stored[-1]), m, p0)[0]
    fits = []
    sets = [y for y in in_burst if y["epoch"] == epoch and y["cycle"] <= latest]
    for c in range(latest, latest - TURN_SPAN, -1):
        now = [y for y in sets if y["cycle"] <= c]
        if not now or not healthy(now[-1]):
            continue
        h = dc_codes(now[-1]) / 2048
        if abs(np.linalg.det(h)) == 0:
            continue
        g = (p0 / 4096) * (rows / 16384) @ np.linalg.inv(h)
        kept = now[-1]["re"] + 1j * now[-1]["im"]
        want = np.array([g[f // 2, 0] * kept[f % 2] + g[f // 2, 1] * kept[2 + f % 2]
                         for f in range(4)])
        limit = TURN_LSB + TURN_REL * np.max(np.abs(want))
        fits.append((float(np.max(np.abs(taps - want))), limit, c))
    return min(fits, key=lambda fit: fit[0] - fit[1]) if fits else None


def check_reseed_phase(tally, group, stim, b, log, in_burst):
    """Each re-seed against the turned healthy taps, or without them each row
    against the stored DC response, as the matching CORDIC turns it."""
    # An estimate can lead its burst's handover, and its epoch tag wraps, so
    # only estimates from shortly before the handover on are the burst's own.
    est = [e for e in log["estimate"]
           if e[1] == b["epoch"] and e[0] > b["cycle"] - ESTIMATE_LEAD]
    p = np.array([complex(*v) for v in b["cfg"]["precomp"]])
    for x in [y for y in in_burst if y["reseed"]]:
        t = x["cycle"]
        epoch = [y for y in in_burst if y["cycle"] < t][-1]["epoch"]
        # Under a divergence pulse the taps that started the re-seed look healthy
        # to this checker, so the stored response is taken one cycle earlier.
        latest = t - RESEED_LAT - HEALTH_LAT
        if [v for v in log["pulse"] if v[0] < t <= v[1] + HEALTH_LAT + RESEED_LAT]:
            latest -= 1
        stored = [y for y in in_burst if y["epoch"] == epoch and
                  y["cycle"] <= latest and healthy(y)]
        m = source_matrix(b, est, t)
        fit = turned_fit(x, stored, in_burst, epoch, latest, m, p.sum() / 2)
        if fit is not None and fit[0] <= fit[1]:
            tally(group, True, "re-seed taps turned from the last healthy set",
                  "%s, re-seed at %d" % (stim, t), "within %.1f LSB" % fit[1],
                  "%.1f LSB off the set of cycle %d" % (fit[0], fit[2]))
            continue

        # expected exchange and rotation, the order test on the 16-bit correlations
        order, turn, kept = [0, 1], [0.0, 0.0], [np.inf, np.inf]
        if stored:
            order, turn, kept = matched_rows(dc_codes(stored[-1]), m, p.sum())[1:]

        # loaded rows against the matched rows, each path at its best offset
        taps = x["re"] + 1j * x["im"]
        for i in range(2):
            seen, spread, power = 0j, 0.0, 0.0
            for col in range(2):
                fits = []
                for o in range(-2, 3):
                    g = np.array([m[order[i], col] * p[k - o] / 16384 if 0 <= k - o < NTAPS
                                  else 0j for k in range(NTAPS)])
                    fits.append((np.sum(taps[2 * i + col] * np.conj(g)), g, o))
                v, g, o = max(fits, key=lambda fit: abs(fit[0]))
                shifted = np.array([abs(p[k - o]) if 0 <= k - o < NTAPS else 0.0
                                    for k in range(NTAPS)])
                seen += v
                spread += np.sum(np.sqrt(2) * (1 + shifted / 16384) * np.abs(g))
                power += np.sum(np.abs(g) ** 2)

            # floor of the turned row and of the taps, one LSB each, and the cut of c
            limit = CORDIC_DEG + np.degrees(np.arcsin(min(1.0, spread / max(power, 1e-9))))
            limit += np.degrees(min(np.pi, np.sqrt(2) / max(kept[i], 1e-9)))
            error = np.degrees(np.angle(seen * np.exp(-1j * turn[i])))
            tally(group, abs(error) <= limit,
                  "re-seed row %d phase %s" % (i, "matched to the stored response" if stored
                                               else "as the source"),
                  "%s, re-seed at %d" % (stim, t), "within %.3f deg of %.3f deg" %
                  (limit, np.degrees(turn[i])), "%.4f deg off" % error)


# -----------------------------------------------------------------------------
# Accepted sources
# -----------------------------------------------------------------------------
def last_before(items, t):
    cur = None
    for it in items:
        if it[0] <= t:
            cur = it
    return cur


def step_scale(pdl):
    """Scale s in U1.8 from the PDL estimate in Q8.8 dB."""
    k = min(max((pdl + 16) // 32, 0), 32)
    return int(round(128 * (1 + 10 ** (-k / 80))))


def source_scale(kind, s, n):
    """sigma of a source, three quarters of s for CMA on the payload."""
    if kind == "cma" and n >= T_PAYLOAD:
        return s - s // 4
    return s


def ring_of(power):
    return 0 if power < RING_LOW else 1 if power < RING_HIGH else 2


def radius_error(yr, yi, r2, sigma=SCALE_ONE):
    q = r2 - (yr * yr + yi * yi)
    r = max(q, -2 ** 19) // 16
    return ((yr * sigma) // 64 * r) // 2 ** 16, ((yi * sigma) // 64 * r) // 2 ** 16


def reseed_window_cycle(eq_list, t_from, t_load):
    """Window cycle of the last active equalizer output from t_from up to the load."""
    seen = [v[2] for v in eq_list if t_from <= v[0] <= t_load]
    return seen[-1] if seen else None


# -----------------------------------------------------------------------------
# Source schedule
# -----------------------------------------------------------------------------
class Source:
    """One row of the source table. Phases give the step field by window cycle."""

    def __init__(self, kind, port, error, lbase, when, phases, stops=False):
        self.kind = kind
        self.port = port
        self.error = error
        self.lbase = lbase
        self.when = when
        self.phases = phases
        self.stops = stops

    def shift(self, state, n):
        for end, field in self.phases:
            if end is None or n < end(state):
                return state.reg[field]
        raise ValueError("no phase of %s covers window cycle %d" % (self.kind, n))


# rows in priority order, the first whose condition holds is accepted
SCHEDULE = (
    Source("dd", "err", "err", 10,
           lambda s, n: s.fmt == 0,
           [(None, "dd_shift")], stops=True),
    Source("dd16", "err", "err", 10,
           lambda s, n: s.fmt == 1 and n >= s.base + s.reg["rde_cycles"],
           [(None, "dd16_shift")], stops=True),
    Source("cma", "eq", "cma", 9,
           lambda s, n: n < T_PAYLOAD or (s.fmt == 0 and not s.reg["dd_enable"]),
           [(lambda s: s.reg["cma_fast_cycles"], "cma_fast_shift"), (None, "cma_shift")]),
    Source("rde", "eq", "rde", 9,
           lambda s, n: s.fmt == 1 and n >= T_PAYLOAD and not s.stop,
           [(None, "rde_shift")]),
)
ROWS = {row.kind: row for row in SCHEDULE}
DD_KINDS = tuple(row.kind for row in SCHEDULE if row.port == "err")


class Accepted(tuple):
    """Kind and epoch of an accepted source, with its step shift, window cycle,
    scale and cycles to its tap write."""

    def __new__(cls, kind, epoch, shift, n, sigma=SCALE_ONE, lat=GRAD_LAT):
        obj = super().__new__(cls, (kind, epoch))
        obj.shift = shift
        obj.n = n
        obj.sigma = sigma
        obj.lat = lat
        return obj

    @property
    def port(self):
        return ROWS[self[0]].port


def write_source(accepted, t, grad_lat):
    """Accepted source whose step is written in cycle t, or None."""
    a = accepted.get(t - grad_lat + ERR_AHEAD)
    if a is not None and a.port == "err":
        return a
    a = accepted.get(t - grad_lat)
    if a is not None and a.port == "eq":
        return a
    return None


def write_cycle(accepted, t):
    return t + accepted[t].lat


class State:
    """Hand-off state of the unit: format, radius-directed stop and bound B."""

    def __init__(self):
        self.clear()
        self.reg = {}

    def clear(self):
        self.epoch, self.fmt, self.stop, self.handed = None, 0, False, False
        self.base, self.hov_load, self.scale = T_PAYLOAD, None, SCALE_ONE

    def handover(self, t, fmt, pdl):
        self.handed, self.fmt, self.stop = True, fmt, False
        self.base, self.hov_load, self.scale = T_PAYLOAD, t, step_scale(pdl)

    def reseed(self, c_r):
        self.base = max(T_PAYLOAD, c_r if c_r is not None else 0)
        self.stop = False

    def pick(self, e, v):
        """Row accepted for error line e and equalizer line v, or None."""
        for row in SCHEDULE:
            if row.port == "err":
                if e is None or not self.reg["dd_enable"] or e[1] != self.epoch:
                    continue
                n = e[2]
            else:
                if v is None or v[1] != self.epoch or v[3]:
                    continue
                n = v[2]
            if row.when(self, n):
                return row, n
        return None, None


def source_model(log, loads, grad_lat=GRAD_LAT):
    """Kind, epoch and step of the source accepted in each cycle. An equalizer
    source two cycles ahead of an accepted error source is dropped."""
    regs = log["reg"]
    hov_loads = {h["load"]: h["pdl"] for h in log["hov"]}
    load_at = {ld["cycle"]: ld for ld in loads}
    eq = {v[0]: v for v in log["eq"]}
    err = {v[0]: v for v in log["err"]}
    resets = sorted(log["reset"])
    times = set(eq) | set(err) | set(load_at)
    accepted = {}
    if not times:
        return accepted
    state = State()
    for t in range(min(times), max(times) + 1):
        while resets and resets[0] <= t:
            resets.pop(0)
            state.clear()
        current = last_before(regs, t)
        if current is None:
            continue
        state.reg = current[1]
        ld = load_at.get(t)
        if ld is not None and (state.epoch is None or ld["epoch"] != state.epoch):
            state.epoch = ld["epoch"]
            if t in hov_loads:
                state.handover(t, state.reg["fmt"], hov_loads[t])
            elif ld["reseed"] and state.hov_load is not None:
                state.reseed(reseed_window_cycle(log["eq"], state.hov_load, t))
        if not state.handed:
            continue
        row, n = state.pick(err.get(t), eq.get(t))
        if row is None:
            continue
        if row.stops:
            state.stop = True
        lat = grad_lat - ERR_AHEAD if row.port == "err" else grad_lat
        accepted[t] = Accepted(row.kind, state.epoch, row.shift(state, n), n,
                               source_scale(row.kind, state.scale, n), lat)
    for t in sorted(accepted):
        behind = accepted.get(t - ERR_AHEAD)
        if accepted[t].port == "err" and behind is not None and behind.port == "eq":
            del accepted[t - ERR_AHEAD]
    return accepted


# -----------------------------------------------------------------------------
# Gradient steps, bit-exact from the accepted sources
# -----------------------------------------------------------------------------
def seed_accumulators(a, b, conf, precomp):
    if not conf:
        a, b = (16384, 0), (0, 0)
    m = [[a, b], [(-b[0], b[1]), (a[0], -a[1])]]
    acc = np.zeros((2, 4, NTAPS), dtype=np.int64)
    for r in range(2):
        for c in range(2):
            mr, mi = m[r][c]
            for k in range(NTAPS):
                pr, pi = precomp[k]
                acc[0, 2 * r + c, k] = sat(floor_div(mr * pr - mi * pi, 2 ** 6), 24)
                acc[1, 2 * r + c, k] = sat(floor_div(mr * pi + mi * pr, 2 ** 6), 24)
    return acc


def check_gradients(tally, p, log, loads, grad_lat, accepted):
    ng = min(p, 16)
    step = p // ng
    log2ng = int(np.log2(ng))
    ns = 2 * p
    xs = {v[0]: v for v in log["x"]}
    eq_data = {v[0]: v for v in log["eq_data"]}
    err_data = {v[0]: v for v in log["err_data"]}
    hovs = log["hov"]
    cfgs = log["cfg"]
    trial_loads = trial_load_cycles(log)
    hov_loads = {h["load"]: h for h in hovs}
    resets = sorted(log["reset"])
    load_at = {ld["cycle"]: ld for ld in loads}

    def samples(t_in, shift, pol):
        """Truncated samples of input cycle t_in, index -5 .. 2P + 4."""
        out = {}
        for dt in (-1, 0, 1):
            v = xs.get(t_in + dt)
            if v is None:
                continue
            base = 3 + pol * 2 * ns
            for s in range(ns):
                out[s + dt * ns] = (v[base + s] // 16, v[base + ns + s] // 16)
        return out

    def increment(t_src, source):
        row = ROWS[source[0]]
        lsh = row.lbase - log2ng - source.shift
        if row.error == "err":
            v = err_data[t_src]
            epoch, wcycle = v[1], v[2]
            e = np.array(v[3:3 + 4 * ng]).reshape(ng, 4) * source.sigma // SCALE_ONE
            ex = [(e[g, 0], e[g, 1]) for g in range(ng)]
            ey = [(e[g, 2], e[g, 3]) for g in range(ng)]
            # the shift of the equalizer output that the error refers to
            shift = 0
            for t in range(t_src - 1, t_src - 80, -1):
                if t in eq_data and eq_data[t][1] == epoch and eq_data[t][2] == wcycle:
                    shift = eq_data[t][4]
                    break
            t_in = None
            for t in range(t_src - 1, t_src - 80, -1):
                if t in xs and xs[t][1] == 1 and xs[t][2] == wcycle:
                    t_in = t
                    break
        else:
            v = eq_data[t_src]
            wcycle, shift = v[2], v[4]
            lanes = np.array(v[5:5 + 4 * ng]).reshape(ng, 4)
            errs = []
            for col in (0, 2):
                errs_of_pol = []
                for g in range(ng):
                    yr, yi = int(lanes[g, col]), int(lanes[g, col + 1])
                    r2 = RING_R2[ring_of(yr * yr + yi * yi)] if row.error == "rde" else 2 ** 18
                    errs_of_pol.append(radius_error(yr, yi, r2, source.sigma))
                errs.append(errs_of_pol)
            ex, ey = errs
            t_in = t_src - LAT_MIMO
        if t_in is None or t_in not in xs:
            return None
        x = [samples(t_in, shift, 0), samples(t_in, shift, 1)]
        d = np.zeros((2, 4, NTAPS), dtype=np.int64)
        for a, e in enumerate((ex, ey)):
            for b in range(2):
                for k in range(NTAPS):
                    sr = si = 0
                    for g in range(ng):
                        xr, xi = x[b][2 * g * step + 4 - k + shift]
                        er, ei = e[g]
                        sr += er * xr + ei * xi
                        si += ei * xr - er * xi
                    for part, val in ((0, sr), (1, si)):
                        val = val << lsh if lsh >= 0 else val >> -lsh
                        d[part, 2 * a + b, k] = sat(val, 25)
        return d

    def burst_of(t):
        label = None
        for h in hovs:
            if h["cycle"] - 12 <= t:
                label = h["label"]
        return label

    acc = None
    high = None
    exact = True
    handed = False
    epoch = None
    pending = defaultdict(list)
    bad = []
    loose = []
    missing = []
    checked = defaultdict(int)
    t_end = max(xs) if xs else 0
    t0 = min(xs) if xs else 0
    for t in range(t0, t_end + 1):
        while resets and resets[0] <= t:
            resets.pop(0)
            acc, handed, epoch = None, False, None
            pending.clear()
        ld = load_at.get(t)
        steps = pending.pop(t, [])
        if ld is not None and (epoch is None or ld["epoch"] != epoch):
            # seed, trial seed or re-seed
            epoch = ld["epoch"]
            if t in hov_loads:
                acc = seed_accumulators(*hov_loads[t]["seed"])
                high = acc.copy()
                exact = True
                handed = True
            elif t in trial_loads:
                acc = seed_accumulators(*IDENTITY, trial_loads[t]["precomp"])
                high = acc.copy()
                exact = True
            else:
                # the re-seed's bits below the tap LSB are not visible, so track both ends
                acc = np.stack([ld["re"], ld["im"]]).astype(np.int64) * 256
                high = acc + 255
                exact = False
        else:
            for step_epoch, d, src in steps:
                if step_epoch != epoch or acc is None:
                    continue
                new = np.clip(acc + d, -2 ** 23, 2 ** 23 - 1)
                new_high = np.clip(high + d, -2 ** 23, 2 ** 23 - 1)
                if ld is None:
                    if np.any(new >> 8 != acc >> 8) and np.any(new_high >> 8 != high >> 8):
                        missing.append((src, t, burst_of(t)))
                    acc, high = new, new_high
                    continue
                seen = np.stack([ld["re"], ld["im"]])
                off = (seen < new >> 8) | (seen > new_high >> 8)
                checked[burst_of(t)] += 1
                if np.any(off):
                    diff = int(np.max(np.abs(seen - (new >> 8))))
                    (bad if exact else loose).append((src, t, diff, burst_of(t)))
                    new = np.where(off, seen * 256, new)
                    new_high = np.where(off, seen * 256 + 255, new_high)
                acc, high = new, new_high

        # source accepted in this cycle
        if not handed or epoch is None or t not in accepted:
            continue
        d = increment(t, accepted[t])
        if d is not None:
            pending[write_cycle(accepted, t)].append((epoch, d, (accepted[t][0], t)))

    tally("gradient", sum(checked.values()) > 0, "gradient steps checked", "all bursts",
          "> 0", sum(checked.values()))
    for label in sorted(checked, key=str):
        mine = [x for x in bad if x[-1] == label]
        tally(label, not mine, "every step bit-exact from its source", "%d steps" %
              checked[label], "exact", "%d differ, first %s" % (len(mine), mine[:2]))
        mine = [x for x in loose if x[-1] == label]
        tally(label, not mine, "steps after a re-seed within their range", "%d steps" %
              checked[label], "seed bits unknown", "%d outside, first %s" % (len(mine),
                                                                            mine[:2]))
        mine = [x for x in missing if x[-1] == label]
        tally(label, not mine, "every nonzero step is written", "%d steps" % checked[label],
              "write", "missing %s" % mine[:2])


def uncovered(eq, accepted, epoch, after, until):
    """Equalizer cycles of the epoch after the first error with no source."""
    if after is None:
        return []
    return [t for t, v in eq.items() if after < t < until and v[1] == epoch and not v[3] and
            t not in accepted]


def stray_writes(gaps, accepted, writes, grad_lat):
    """Uncovered cycles whose write slot holds a step that no error explains."""
    return [t for t in gaps if t + grad_lat in writes and
            write_source(accepted, t + grad_lat, grad_lat) is None]


def check_last_first(tally, group, stim, accepted, rde, dd, writes):
    """The last radius-directed step and the first decision-directed one are written."""
    want = [write_cycle(accepted, rde[-1]), write_cycle(accepted, dd[0])] if dd and rde else []
    tally(group, bool(want) and rde[-1] < dd[0] and set(want) <= writes,
          "last radius-directed and first decision-directed steps written", stim,
          "writes at %s" % (want or "-"),
          "write cycles near %s" % sorted(w for w in writes if want and abs(w - want[1]) <= 3))


def check_handoffs(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat):
    """Source order of one burst, rings and stale errors around the hand-offs."""
    epoch = ld["epoch"]
    # the next burst's controls apply from its handover, so stop there
    span = [t for t in sorted(accepted) if ld["cycle"] <= t < b["until"] and
            accepted[t][1] == epoch]
    eq = {v[0]: v for v in log["eq_data"]}
    err = {v[0]: v for v in log["err"]}
    kinds = [accepted[t][0] for t in span]
    first_dd = T_PAYLOAD + b["reg"]["rde_cycles"]
    rde = [t for t in span if accepted[t][0] == "rde"]
    dd = [t for t in span if accepted[t][0] in DD_KINDS]
    writes = {x["cycle"] for x in in_burst}

    if group == "qpsk_after_qam":
        tally(group, "rde" not in kinds and dd and err[dd[0]][2] == T_PAYLOAD,
              "QPSK errors taken from window cycle 32 after a 16QAM burst", stim,
              "first error cycle 32, no radius-directed source",
              "first %s, kinds %s" % (err[dd[0]][2] if dd else "none", sorted(set(kinds))))
        return

    # order of the sources and the two switch points
    runs = [k for i, k in enumerate(kinds) if i == 0 or kinds[i - 1] != k]
    want = ["cma", "rde"] + (["dd16"] if b["cfg"]["dd"] else [])
    tally(group, runs == want, "sources in the order of the burst", stim, want, runs)
    tally(group, bool(rde) and eq[rde[0]][2] == T_PAYLOAD,
          "radius-directed from window cycle 32", stim, T_PAYLOAD,
          eq[rde[0]][2] if rde else "none")
    if b["cfg"]["dd"]:
        tally(group, bool(dd) and err[dd[0]][2] == first_dd,
              "first 16QAM error taken at cycle 32 + rde_cycles", stim, first_dd,
              err[dd[0]][2] if dd else "none")
        refused = [t for t in err if ld["cycle"] <= t < dd[0] and err[t][1] == epoch] \
            if dd else []
        tally(group, refused or group == "qam_gap", "errors of the burst refused before the "
              "hand-off", stim, "> 0", len(refused))
        # cycles after the hand-off with an equalizer source and no current error
        gaps = uncovered(eq, accepted, epoch, dd[0] if dd else None, b["until"])
        stray = stray_writes(gaps, accepted, writes, grad_lat)
        tally(group, len(gaps) > 0 and not stray,
              "no radius-directed step after the first error", stim,
              "no write %d cycles after an uncovered equalizer cycle" % grad_lat,
              "%d such cycles, written %s" % (len(gaps), stray[:3]))
        check_last_first(tally, group, stim, accepted, rde, dd, writes)
    else:
        last_eq = max(t for t, v in eq.items() if ld["cycle"] < t < b["until"] and
                      v[1] == epoch and not v[3])
        tally(group, not dd and rde and rde[-1] == last_eq,
              "radius-directed to the burst end with dd_enable low", stim,
              "last source %d, no error taken" % last_eq,
              "last %s, %d errors" % (rde[-1] if rde else "none", len(dd)))
        rises = [t for t, v in log["tapdd"] if v == 1 and ld["cycle"] <= t < b["until"]]
        tally(group, not rises, "tap_dd stays low", stim, "no rise", rises[:2])

    # every ring met by the radius-directed lanes
    rings = [0, 0, 0]
    for t in rde:
        lanes = eq[t][5:]
        for g in range(0, len(lanes), 2):
            rings[ring_of(lanes[g] ** 2 + lanes[g + 1] ** 2)] += 1
    tally(group, min(rings) > 0, "radius-directed lanes on all three rings", stim,
          "each > 0", rings)

    # stale errors on both sides of each hand-off
    stale = [t for t in log["stale"] if ld["cycle"] <= t < b["until"]]
    around = [rde[0]] + ([dd[0]] if dd else [])
    if group != "qam_rde_only":
        near = [min((abs(t - a) for t in stale), default=10 ** 9) for a in around]
        tally(group, bool(stale) and max(near) <= 40, "stale errors around each hand-off",
              stim, "within 40 cycles", near)


def check_schedule(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat, want):
    """Runs of kind and step of each seed's epoch against the switch points of the case.

    want(seed, base, first) gives the runs (kind, shift, first window cycle) expected after
    the handover load (seed 0) or a re-seed load, with base the bound B it sets and
    first the window cycle of the first equalizer output of the seed's epoch. A run
    is expected only where the port delivered a cycle of that epoch at or past its
    first window cycle before the next load."""
    seeds = [ld] + [x for x in in_burst if x["reseed"]]
    writes = {y["cycle"] for y in in_burst}
    for k, x in enumerate(seeds):
        until = seeds[k + 1]["cycle"] if k + 1 < len(seeds) else b["until"]
        span = sorted(t for t, a in accepted.items()
                      if x["cycle"] <= t < until and a[1] == x["epoch"])
        runs = []
        for t in span:
            a = accepted[t]
            if not runs or runs[-1][:2] != (a[0], a.shift):
                runs.append((a[0], a.shift, a.n))
        if k == 0:
            base = T_PAYLOAD
        else:
            c_r = reseed_window_cycle(log["eq"], ld["cycle"], x["cycle"])
            base = max(T_PAYLOAD, c_r if c_r is not None else 0)
        reached = {"eq": max([v[2] for v in log["eq"] if x["cycle"] <= v[0] < until and
                              v[1] == x["epoch"] and not v[3]] or [-1]),
                   "err": max([v[2] for v in log["err"] if x["cycle"] <= v[0] < until and
                               v[1] == x["epoch"]] or [-1])}
        first = min([v[2] for v in log["eq"] if x["cycle"] <= v[0] < until and
                     v[1] == x["epoch"]] or [-1])
        expected = [r for r in want(k, base, first) if r[2] <= reached[ROWS[r[0]].port]]
        print("FIGURE %s seed %d at %d, B %d, runs %s" % (group, k, x["cycle"], base, runs))
        tally(group, runs == expected, "sources and steps %s" %
              ("from the handover" if k == 0 else "after re-seed %d (B = %d)" % (k, base)),
              "%s, load at %d" % (stim, x["cycle"]), expected, runs)

        # the first step of every later run is written
        edges = [t for i, t in enumerate(span) if i > 0 and
                 (accepted[span[i - 1]][0], accepted[span[i - 1]].shift) !=
                 (accepted[t][0], accepted[t].shift)]
        lost = [t for t in edges if write_cycle(accepted, t) not in writes]
        tally(group, not lost, "first step of each run written",
              "%s, load at %d" % (stim, x["cycle"]),
              "writes after %s" % edges, lost)


def check_marks(tally, group, stim, b, log, accepted, in_burst, grad_lat):
    """Stale equalizer cycles and forced re-seeds that the bench placed."""
    writes = {x["cycle"] for x in in_burst}
    for t in [t for t in log["stale_eq"] if b["cycle"] < t < b["until"]]:
        explained = write_source(accepted, t + grad_lat, grad_lat) is not None
        tally(group, (t + grad_lat in writes) == explained,
              "equalizer cycle of an older epoch refused", "%s, stale output at %d" % (stim, t),
              "write at %d only for a current source" % (t + grad_lat),
              "write" if t + grad_lat in writes else "none")

    # Verdicts stop at the first truncated output, so a pulse from then on
    # starts nothing, and one well ahead of it starts a re-seed that completes.
    reseeds = [x["cycle"] for x in in_burst if x["reseed"]]
    truncated = [v[0] for v in log["eq"] if b["cycle"] < v[0] < b["until"] and v[3]]
    cut = min(truncated) if truncated else None
    for start, end in [v for v in log["pulse"] if b["cycle"] < v[0] < b["until"]]:
        loads = [t for t in reseeds if start < t <= end + HEALTH_LAT + RESEED_LAT]
        if cut is not None and start >= cut:
            want = 0
        elif cut is not None and start > cut - HEALTH_LAT - PULSE_MARGIN:
            continue
        else:
            want = 1
        tally(group, len(loads) == want, "re-seed forced by a divergence pulse",
              "%s, diverge_max 1 from %d to %d, first truncated output %s" %
              (stim, start, end, cut), "%d re-seed loads" % want, loads)


def check_qam_reseed(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat):
    """Sources of a 16QAM burst around its first re-seed in decision-directed mode."""
    rde_cycles = b["reg"]["rde_cycles"]
    reseeds = [x for x in in_burst if x["reseed"]]
    tally(group, bool(reseeds), "re-seed in the payload", stim, ">= 1", 0)
    if not reseeds:
        return
    t_load, epoch = reseeds[0]["cycle"], reseeds[0]["epoch"]
    until = reseeds[1]["cycle"] if len(reseeds) > 1 else b["until"]
    eq = {v[0]: v for v in log["eq"]}
    err = {v[0]: v for v in log["err"]}
    writes = {x["cycle"] for x in in_burst}
    long_gate = group == "qam_reseed_long"

    # decision-directed mode before the load
    dd_before = [t for t, (k, e) in accepted.items()
                 if ld["cycle"] <= t < t_load and e == ld["epoch"] and k == "dd16"]
    rises = [t for t, v in log["tapdd"] if v == 1 and ld["cycle"] <= t < t_load]
    tally(group, bool(dd_before) and bool(rises), "decision-directed mode before the re-seed",
          stim, "16QAM errors taken and tap_dd high before %d" % t_load,
          "%d errors, tap_dd rises %s" % (len(dd_before), rises[:1]))

    # gate from the window cycle of the load
    c_r = reseed_window_cycle(log["eq"], ld["cycle"], t_load)
    gate = max(T_PAYLOAD, c_r) + rde_cycles
    last_cycle = max(v[2] for t, v in eq.items() if t_load <= t < b["until"])
    end_db = crosstalk_db(cursor(in_burst[-1]) @ jones_at(b["jones"], in_burst[-1]["cycle"]))[0]
    print("FIGURE %s re-seed at %d, window cycle %d, gate %d, last window cycle %d, "
          "crosstalk at the end %.1f dB" % (group, t_load, c_r, gate, last_cycle, end_db))
    tally(group, (gate > last_cycle) == long_gate, "gate placed for the case", stim,
          "gate %s last window cycle %d" % ("past" if long_gate else "before", last_cycle),
          "gate %d" % gate)
    if not long_gate:
        tally(group, len(reseeds) == 1, "one re-seed", stim, 1, len(reseeds))

    # order of the sources after the load
    span = sorted(t for t, (k, e) in accepted.items() if t_load <= t < until and e == epoch)
    kinds = [accepted[t][0] for t in span]
    runs = [k for i, k in enumerate(kinds) if i == 0 or kinds[i - 1] != k]
    want = ["rde"] if long_gate else ["rde", "dd16"]
    tally(group, runs == want, "sources after the re-seed", stim, want, runs)
    rde = [t for t in span if accepted[t][0] == "rde"]
    dd = [t for t in span if accepted[t][0] == "dd16"]
    new_eq = sorted(t for t, v in eq.items() if t_load <= t < until and v[1] == epoch)
    tally(group, bool(rde) and bool(new_eq) and rde[0] == new_eq[0],
          "radius-directed from the first output on the new taps", stim,
          "cycle %s" % (new_eq[:1]), "cycle %s" % rde[:1])

    # errors of the new epoch on both sides of the gate
    refused = [t for t, v in err.items() if t_load <= t < until and v[1] == epoch and
               v[2] < gate]
    tally(group, bool(refused), "errors of the new epoch below the gate refused", stim,
          "> 0 below %d" % gate, len(refused))
    if long_gate:
        tally(group, not dd and bool(rde) and rde[-1] == new_eq[-1],
              "radius-directed to the burst end", stim,
              "last source %s, no error taken" % new_eq[-1:],
              "last %s, %d errors" % (rde[-1:], len(dd)))
        falls = [t for t, v in log["tapdd"] if v == 0 and t_load <= t < b["until"]]
        tally(group, not falls, "tap_dd held over the re-seed", stim, "no fall", falls[:2])
    else:
        cycles = {v[2] for t, v in err.items() if t_load <= t < until and v[1] == epoch}
        tally(group, gate - 1 in cycles and gate in cycles, "new errors straddle the gate",
              stim, "cycles %d and %d" % (gate - 1, gate), "missing" if not
              (gate - 1 in cycles and gate in cycles) else "both")
        tally(group, bool(dd) and err[dd[0]][2] == gate, "first error taken at the gate",
              stim, gate, err[dd[0]][2] if dd else "none")
        check_last_first(tally, group, stim, accepted, rde, dd, writes)

        # equalizer cycles with no current error after the first one taken
        gaps = uncovered(eq, accepted, epoch, dd[0] if dd else None, until)
        stray = stray_writes(gaps, accepted, writes, grad_lat)
        tally(group, len(gaps) > 0 and not stray,
              "radius-directed stop set again by the first error", stim,
              "no write %d cycles after an uncovered equalizer cycle" % grad_lat,
              "%d such cycles, written %s" % (len(gaps), stray[:3]))

    # stale errors that pass the gate on their window cycle
    stop_at = dd[0] if dd else until
    stale = [t for t, v in err.items() if t_load < t < stop_at and v[1] != epoch and
             v[2] >= gate]
    tally(group, bool(stale), "stale errors past the gate before the first new error taken",
          stim, "> 0", len(stale))


# -----------------------------------------------------------------------------
# Switch points of the schedule cases
# -----------------------------------------------------------------------------
def preamble_runs(kind, fast_cycles, fast_shift, shift, start):
    """A handover that requests its own job loads 4 cycles late, so its epoch
    starts at window cycle 2 (start) instead of 0."""
    start = max(start, 0)
    runs = [(kind, fast_shift, start)] if fast_cycles > start else []
    if fast_cycles < T_PAYLOAD and (not runs or fast_shift != shift):
        runs.append((kind, shift, max(fast_cycles, start)))
    return runs


def want_qpsk(reg):
    def want(k, base, first):
        runs = []
        if k == 0:
            runs = preamble_runs("cma", reg["cma_fast_cycles"], reg["cma_fast_shift"],
                                 reg["cma_shift"], first)
            first = T_PAYLOAD
        return runs + [("dd", reg["dd_shift"], first)] if reg["dd_enable"] else runs
    return want


def want_qam(reg):
    def want(k, base, first):
        runs = []
        if k == 0:
            runs = preamble_runs("cma", reg["cma_fast_cycles"], reg["cma_fast_shift"],
                                 reg["cma_shift"], first)
            first = T_PAYLOAD
        runs.append(("rde", reg["rde_shift"], first))
        if reg["dd_enable"]:
            runs.append(("dd16", reg["dd16_shift"], base + reg["rde_cycles"]))
        return runs
    return want


SCHEDULE_CASES = {
    "qpsk_marks": want_qpsk,
    "qam_marks": want_qam,
    "qpsk_before_16": want_qpsk,
    "qam_max": want_qam,
    "qam_min": want_qam,
    "qam_nofast": want_qam,
    "track16": want_qam,
    "qpsk_after_16": want_qpsk,
}


def main():
    p = int(sys.argv[1])
    log, end = parse(sys.argv[2])
    grad_lat = int(sys.argv[3]) if len(sys.argv) > 3 else GRAD_LAT
    tally = Tally()
    tally("run", end is not None, "run completed", "", "end line", "none")
    tally("hold", not log["hold"], "taps and epoch hold between loads", "every cycle",
          "no change without load", "changes at %s" % log["hold"][:5])
    tally("hold", not log["reseed_alone"], "tap_reseed only with a load", "every cycle",
          "with load", "alone at %s" % log["reseed_alone"][:5])

    loads = log["load"]
    load_at = {ld["cycle"]: ld for ld in loads}
    hovs = log["hov"]
    cfgs = log["cfg"]
    bursts = []
    for k, h in enumerate(hovs):
        nxt = hovs[k + 1]["cycle"] if k + 1 < len(hovs) else end
        nxt_load = hovs[k + 1]["load"] if k + 1 < len(hovs) else end
        bursts.append(dict(h, cfg=cfgs[k], reg=log["reg"][k][1], jones=log["jones"][k],
                           until=nxt, until_load=nxt_load))

    def cfg_at(t):
        cur = None
        for c in cfgs:
            if c["cycle"] <= t:
                cur = c
        return cur

    # accepted sources by cycle, with their epoch
    accepted = source_model(log, loads, grad_lat)
    sources = defaultdict(list)
    for t, epoch, wcycle, trunc in log["eq"]:
        sources[t].append(("cma", epoch, wcycle, trunc))
    for t, epoch, wcycle in log["err"]:
        sources[t].append(("dd", epoch, wcycle, 0))

    # ---- epoch and seed loads ------------------------------------------------
    epoch = 0
    seed_cycles = {h["load"] for h in hovs} | set(trial_load_cycles(log))
    prev = None
    seed_loads = []
    grad_bad = []
    resets = list(log["reset"])
    for ld in loads:
        t = ld["cycle"]
        while resets and resets[0] < t:
            r = resets.pop(0)
            epoch = 0
            prev = None
            after = [h["load"] for h in hovs if h["cycle"] > r]
            first = after[0] if after else None
            tally("reset", t == first and ld["epoch"] == 1,
                  "first load after reset is the next seed with epoch 1",
                  "reset at %d, errors of epoch 0 after it" % r,
                  "cycle %s epoch 1" % first, "cycle %d epoch %d" % (t, ld["epoch"]))
        is_seed = prev is None or ld["epoch"] != prev["epoch"]
        if is_seed:
            tally("epoch", ld["epoch"] == (epoch + 1) % 16, "epoch advances by one at a seed",
                  "load at %d" % t, (epoch + 1) % 16, ld["epoch"])
            tally("epoch", t in seed_cycles or ld["reseed"] == 1,
                  "new epoch only at a trial or handover load or a re-seed", "load at %d" % t,
                  "seed or re-seed", "neither")
            epoch = ld["epoch"]
            seed_loads.append(ld)
        else:
            # a gradient write traced back to an accepted source of this epoch
            src = write_source(accepted, t, grad_lat)
            if src is None or src[1] != ld["epoch"]:
                grad_bad.append(t)
        prev = ld
    tally("epoch", not grad_bad, "every gradient write has an accepted error source %d or "
          "equalizer source %d cycles earlier with the current epoch" %
          (grad_lat - ERR_AHEAD, grad_lat), "all writes", "none without",
          "%d writes, first %s" % (len(grad_bad), grad_bad[:5]))

    for b in bursts:
        group = b["label"]
        stim = "%s handover at %d" % (b["label"], b["cycle"])
        ld = load_at.get(b["load"])
        if ld is None:
            tally(group, False, "seed load at handover + %d" % (b["load"] - b["cycle"]), stim,
                  "load at %d" % b["load"], "none")
            continue
        re, im = seed_taps(*b["seed"])
        diff = int(max(np.max(np.abs(re - ld["re"])), np.max(np.abs(im - ld["im"]))))
        tally(group, diff == 0, "seed taps floor(M precomp / 2^14) at handover + %d" %
              (b["load"] - b["cycle"]), stim, "exact", "largest difference %d" % diff)
        prior = [x for x in loads if x["cycle"] < ld["cycle"]]
        if prior:
            was_reset = any(prior[-1]["cycle"] <= r < ld["cycle"] for r in log["reset"])
            want = 1 if was_reset else (prior[-1]["epoch"] + 1) % 16
            tally(group, ld["epoch"] == want, "seed epoch", stim, want, ld["epoch"])

        # the seed holds until a source of the new epoch can reach the taps
        mine = sorted(t for t, (kind, e) in accepted.items()
                      if ld["cycle"] <= t < b["until_load"] and e == ld["epoch"])
        first_src = mine[0] if mine else None
        first_write = write_cycle(accepted, first_src) if first_src is not None else 10 ** 9
        early = [x["cycle"] for x in loads if ld["cycle"] < x["cycle"] < first_write]
        tally(group, not early, "no write before the step of the first current source (stale "
              "errors dropped)", stim, "from %s" % first_write, "writes at %s" % early[:4])

        in_burst = [x for x in loads if ld["cycle"] <= x["cycle"] < b["until"]]
        j = b["jones"]
        check_reseed_phase(tally, group, stim, b, log, in_burst)

        # decision-directed mode flag
        if b["cfg"]["dd"]:
            dd_writes = [x["cycle"] for x in in_burst
                         if x["epoch"] == ld["epoch"] and x["cycle"] != ld["cycle"] and
                         (write_source(accepted, x["cycle"], grad_lat) or ("", -1))[0] in
                         DD_KINDS]
            rises = [t for t, v in log["tapdd"] if v == 1 and ld["cycle"] <= t < b["until"]]
            if group in ("dd_switch", "track", "track16", "qam_handoff", "qam_gap",
                         "qpsk_after_qam") + \
                    RESEED_GROUPS:
                tally(group, bool(dd_writes) and bool(rises) and rises[0] == dd_writes[0],
                      "tap_dd rises with the first decision-directed write", stim,
                      dd_writes[:1], rises[:1])
            if group == "dd_silent":
                last_cma = max([t for t, e, w, tr in log["eq"]
                                if b["cycle"] < t < b["until"] and w < T_PAYLOAD] or [0])
                late = [x["cycle"] for x in in_burst if x["cycle"] > last_cma + grad_lat]
                tally(group, not late, "no write after the preamble without errors", stim,
                      "none after %d" % (last_cma + grad_lat), late[:4])
        falls = [t for t, v in log["tapdd"] if v == 0 and t == ld["cycle"]]
        was_dd = [t for t, v in log["tapdd"] if t < ld["cycle"]]
        if was_dd and log["tapdd"][[t for t, v in log["tapdd"]].index(was_dd[-1])][1] == 1:
            tally(group, bool(falls), "tap_dd cleared by the handover seed load", stim,
                  ld["cycle"], falls)

        # convergence on the main cursor
        def xt(x):
            return crosstalk_db(cursor(x) @ jones_at(j, x["cycle"]))

        if group in ("cma_seed", "cma_fast", "dd_switch", "cma_identity", "track", "track16",
                     "pdl_cma", "pdl_track") + QAM_GROUPS:
            first_db = xt(in_burst[0])[0]
            last = in_burst[-1]
            last_db = xt(last)[0]
            limit = {"cma_seed": -25, "cma_fast": -25, "dd_switch": -20, "cma_identity": -15,
                     "track": -17, "track16": -20, "qam_handoff": -20, "qam_gap": -20,
                     "qam_rde_only": -20, "pdl_cma": -20, "pdl_track": -15}[group]
            print("FIGURE %s crosstalk seed %.1f dB, end %.1f dB, energy %.2f" % (
                group, first_db, last_db, energy(last)))
            tally(group, last_db <= limit, "crosstalk at the burst end", stim,
                  "<= %d dB (seed %.1f dB)" % (limit, first_db), "%.1f dB" % last_db)
            tally(group, energy(last) < 4.0, "tap energy bounded", stim, "< 4",
                  "%.2f" % energy(last))
            if group in ("cma_seed", "cma_fast"):
                t5 = in_burst[0]["cycle"] + 9 + grad_lat + 5 * 64
                near = [x for x in in_burst if x["cycle"] <= t5]
                db5 = xt(near[-1])[0]
                tally(group, db5 <= first_db - 15, "decay over five time constants", stim,
                      "<= %.1f dB" % (first_db - 15), "%.1f dB" % db5)
            if group == "cma_identity":
                tally(group, rho(last) >= 0.5, "separating solution (rho)", stim, ">= 0.5",
                      "%.3f" % rho(last))
            if group in ("track", "track16", "pdl_track"):
                half = [x for x in in_burst if x["cycle"] > (in_burst[0]["cycle"] +
                                                             in_burst[-1]["cycle"]) / 2]
                worst = max(xt(x)[0] for x in half)
                print("FIGURE %s worst crosstalk in the second half %.1f dB" % (group, worst))
                tally(group, worst <= limit, "crosstalk while tracking 1 Mrad/s", stim,
                      "<= %d dB" % limit, "%.1f dB" % worst)
            reseeds = [x for x in in_burst if x["reseed"]]
            tally(group, not reseeds, "no re-seed", stim, 0, len(reseeds))

        if group in QAM_GROUPS + ("qpsk_after_qam",):
            check_handoffs(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat)

        check_marks(tally, group, stim, b, log, accepted, in_burst, grad_lat)
        if group in SCHEDULE_CASES:
            check_schedule(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat,
                           SCHEDULE_CASES[group](b["reg"]))

        if group in RESEED_GROUPS:
            check_qam_reseed(tally, group, stim, b, ld, log, accepted, in_burst, grad_lat)

        if group == "reseed_shift":
            reseeds = [x for x in in_burst if x["reseed"]]
            shifts = {v[4] for v in log["eq_data"] if b["cycle"] < v[0] < b["until"]}
            tally(group, bool(reseeds) and shifts == {1}, "re-seed in a burst at shift +1",
                  stim, "re-seed, eq shift {1}", "%d re-seeds, shifts %s" % (len(reseeds),
                                                                         sorted(shifts)))

        if group in ("singular", "diverge", "singular_off"):
            reseeds = [x for x in in_burst if x["reseed"]]
            if group == "singular_off":
                tally(group, not reseeds, "no re-seed with reseed_enable low", stim, 0,
                      len(reseeds))
                continue
            tally(group, bool(reseeds), "re-seed", stim, ">= 1", len(reseeds))
            last_seed = ld["cycle"]
            for x in reseeds:
                tally(group, x["cycle"] - last_seed >= RESEED_HOLDOFF,
                      "re-seed hold-off", stim, ">= 64 cycles", x["cycle"] - last_seed)
                last_seed = x["cycle"]
            if group == "singular" and reseeds:
                x = reseeds[0]
                g_after = cursor(x) @ jones_at(j, x["cycle"])
                straight = crosstalk_db(g_after)[1]
                tally(group, straight <= -15, "re-seed keeps the output order", stim,
                      "straight crosstalk <= -15 dB", "%.1f dB" % straight)

    check_trials(tally, p, log, loads)
    check_gradients(tally, p, log, loads, grad_lat, accepted)

    for g in sorted(tally.groups):
        print("GROUP %-14s %5d passed %3d failed" % (g, *tally.groups[g]))
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    sys.exit(1 if tally.failed else 0)


if __name__ == "__main__":
    main()
