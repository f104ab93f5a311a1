#!/usr/bin/env python3
# =============================================================================
# osd_freq_ref.py : frequency search and NCO stimulus, reference and checker
# =============================================================================
"""Usage: osd_freq_ref.py gen P OUTDIR | check P OUTDIR"""

import sys
from collections import defaultdict

import numpy as np

SYM_ONE = 512
BAUD = 25.6e9
LAT_NCO = 5
LAT_HOV = 20
PRE_CYCLES = 32
SEEDS = dict(PRE_X=0x7B3D, PRE_Y=0x1C6A)

# periodogram search
LAGS = (1, 4, 7, 10, 12, 14, 15, 16)
WEIGHTS = (1, 1, 1, 1, 1, 1, 1, 1)
G_C, I_C = 64, 20
G_F, J_F = 512, 4
G_MAX = I_C / G_C + J_F / G_F

# frequency register, bits below the FREQ LSB
REG_FRAC = 16
REG_W = 20 + REG_FRAC



# -----------------------------------------------------------------------------
# Sequences and fixed-point helpers
# -----------------------------------------------------------------------------
def lfsr_symbols(seed, count):
    state = seed
    out = np.empty(count, dtype=complex)
    for i in range(count):
        bits = []
        for _ in range(2):
            bit = ((state >> 14) ^ (state >> 13)) & 1
            state = ((state << 1) | bit) & 0x7FFF
            bits.append(bit)
        out[i] = ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / np.sqrt(2)
    return out


def signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def sin_table():
    return [int(np.floor(2048 * np.sin(2 * np.pi * (i + 0.5) / 1024) + 0.5)) for i in range(256)]


# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
def case_list(rng):
    cases = []

    def add(label, ghz, snr=7.0, **kw):
        c = dict(label=label, ghz=ghz, snr=snr, mix="none", trial=False, payload_ghz=None,
                 insert=(), amp=1.0, reset_at=None,
                 prior=None, prior_valid=0, prior_enable=0, track=0, track_shift=5, ffb=[])
        c.update(kw)
        cases.append(c)

    add("zero", 0.0)
    for ghz in (1.0, -1.0, 2.0, -2.0):
        add("offset_%+.2f" % ghz, ghz)
    for ghz in (2.05, -2.05):
        add("beyond_%+.2f" % ghz, ghz)
    for ghz in (2.0, -2.0, 2.05, -2.05):
        add("edge_clean_%+.2f" % ghz, ghz, snr=None)
    add("clean_off_grid", 0.6171875 + 0.0031, snr=None)
    # saturated fourth powers, an all-zero window where every candidate ties, and
    # a weak burst that leaves the lag sums small
    add("full_scale", -0.9, snr=None, amp=3.9)
    add("zero_input", 0.0, snr=None, amp=0.0)
    add("quiet", 1.4, amp=0.25)
    for ghz in (0.0, 1.0, -1.0, 2.0, -2.0, 2.05, -2.05, -1.55):
        add("dgd_%+.2f" % ghz, ghz, mix="dgd")
    add("skew_+0.70", 0.7, mix="skew")
    add("skew_-1.80", -1.8, mix="skew")
    for k in range(4):
        add("random_%d" % k, float(rng.uniform(-2.0, 2.0)))
    add("trial_window", -0.37, trial=True, payload_ghz=1.5)
    # cycles that must stay out of the lag history, right before window cycle 0
    add("trial_adjacent", 1.3, trial=True, insert=("trial", "trial"))
    add("idle_adjacent", -1.7, insert=("idle",))
    add("prior", 0.5, prior=int(0.52e9 / BAUD * 2 ** 22), prior_valid=1, prior_enable=1)
    add("prior_not_valid", 0.5, prior=54321, prior_valid=0, prior_enable=1)
    add("prior_disabled", -0.5, prior=-54321, prior_valid=1, prior_enable=0)
    # feedback pulses as (window cycle, epoch offset, delta)
    add("track", 0.8, track=1, track_shift=3,
        ffb=[(5, -1, 30000), (34, 0, 100), (38, 0, -37), (42, -1, 5000), (46, 0, 2000)])
    add("track_off", 0.8, track=0, track_shift=3, ffb=[(34, 0, 3000), (40, 0, -3000)])
    add("track_saturate", 2.0, snr=None, track=1, track_shift=0,
        ffb=[(34, 0, 400000), (38, 0, 400000)])
    add("track_saturate_neg", -2.0, snr=None, track=1, track_shift=0,
        ffb=[(34, 0, -500000), (38, 0, -500000)])
    # reset for three cycles inside the estimation window, then a normal window
    add("reset_mid", 0.9, reset_at=5, prior=40000, prior_valid=1, prior_enable=1)
    add("after_reset", -0.6)
    return cases


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def generate(p, outdir):
    rng = np.random.default_rng(4200 + p)
    cases = case_list(rng)
    length = 48
    win = length + 1 - (-34 // p)
    lead = 3
    guard = 12
    pre = [lfsr_symbols(SEEDS["PRE_X"], PRE_CYCLES * p), lfsr_symbols(SEEDS["PRE_Y"],
                                                                     PRE_CYCLES * p)]
    rows = []
    truth = []
    zero = np.zeros((2, p), dtype=np.int64)

    def row(**kw):
        r = dict(rst=0, valid=0, active=0, first=0, last=0, trial=0, cycle=0, epoch=0,
                 length=0, shift=0, hov=0, hov_epoch=0, prior=0, prior_valid=0, track=0,
                 prior_enable=0, track_shift=5, ffb=0, ffb_epoch=0, ffb_delta=0,
                 re=zero, im=zero)
        r.update(kw)
        rows.append(r)

    for _ in range(6):
        row()
    epoch = 3
    for index, c in enumerate(cases):
        epoch = (epoch + 5) % 16
        prior_code = 0 if c["prior"] is None else c["prior"]

        # symbols of the whole stream of the case, lead-in and guard included
        total = lead + win + guard
        npos = total * p
        n = np.arange(npos) - lead * p
        tx = np.zeros((2, npos + 1), dtype=complex)
        for pol in range(2):
            bits = rng.integers(0, 2, size=(2, npos + 1))
            tx[pol] = ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / np.sqrt(2)
            inside = (n >= 0) & (n < PRE_CYCLES * p)
            tx[pol, :npos][inside] = pre[pol][n[inside]]
        if c["mix"] == "dgd":
            sig = np.stack([0.6 * tx[0, :npos] + 0.6 * tx[1, 1:],
                            0.6 * tx[1, :npos] + 0.6 * tx[0, 1:]])
        elif c["mix"] == "skew":
            sig = np.stack([tx[0, :npos], tx[1, 1:]])
        else:
            sig = tx[:, :npos]
        f = c["ghz"] * 1e9 / BAUD
        turns = f * n
        if c["payload_ghz"] is not None:
            f2 = c["payload_ghz"] * 1e9 / BAUD
            cut = 9 * p
            turns = np.where(n < cut, turns, f * cut + f2 * (n - cut))
        theta = turns + rng.uniform(0, 1)
        z = c["amp"] * sig * np.exp(2j * np.pi * theta)
        if c["snr"] is not None:
            sigma = np.sqrt(10 ** (-c["snr"] / 10) / 2)
            z = z + sigma * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
        zr = np.clip(np.rint(z.real * SYM_ONE), -2047, 2047).astype(np.int64)
        zi = np.clip(np.rint(z.imag * SYM_ONE), -2047, 2047).astype(np.int64)

        # handover, trial cycles, lead-in, window and guard
        start = len(rows) + LAT_HOV
        hov_row = len(rows)
        base = dict(prior_enable=c["prior_enable"], track=c["track"],
                    track_shift=c["track_shift"])
        row(hov=1, hov_epoch=epoch, prior=prior_code, prior_valid=c["prior_valid"], **base)
        for k in range(LAT_HOV - lead - 1 - len(c["insert"])):
            if c["trial"] and 2 <= k < 6:
                junk = rng.integers(-2047, 2048, size=(2, 2, p))
                row(valid=1, trial=1, cycle=k % 2, shift=0 if k < 4 else 1,
                    epoch=(epoch + 1) % 16, re=junk[0], im=junk[1], **base)
            else:
                row(**base)
        ffb_at = {}
        for cyc, off, delta in c["ffb"]:
            ffb_at[cyc] = ((epoch + off) % 16, delta)
        for k in range(total):
            sl = slice(k * p, (k + 1) * p)
            w = k - lead
            if w == 0:
                for kind in c["insert"]:
                    junk = rng.integers(-2047, 2048, size=(2, 2, p))
                    row(valid=int(kind == "trial"), trial=int(kind == "trial"),
                        epoch=(epoch + 1) % 16, re=junk[0], im=junk[1], **base)
            kw = dict(base)
            if 0 <= w < win:
                kw.update(active=1, first=int(w == 0), last=int(w == win - 1), cycle=w,
                          epoch=epoch, length=length)
            else:
                kw.update(epoch=epoch if w >= win else (epoch + 11) % 16)
            if w in ffb_at:
                kw.update(ffb=1, ffb_epoch=ffb_at[w][0], ffb_delta=ffb_at[w][1])
            if c["reset_at"] is not None and c["reset_at"] <= w < c["reset_at"] + 3:
                kw.update(rst=1)
            row(valid=1, re=zr[:, sl], im=zi[:, sl], **kw)
        truth.append(dict(case=c, index=index, start=start, hov_row=hov_row, win=win,
                          epoch=epoch, lead=lead, f=f, z=zr + 1j * zi, prior=prior_code))
        for _ in range(4):
            row(**base)
    for _ in range(10):
        row()

    with open(outdir + "/stim.txt", "w") as fh:
        for r in rows:
            head = [r[k] for k in ("rst", "valid", "active", "first", "last", "trial", "cycle",
                                   "epoch", "length", "shift", "hov", "hov_epoch", "prior",
                                   "prior_valid", "prior_enable", "track", "track_shift",
                                   "ffb", "ffb_epoch", "ffb_delta")]
            data = list(r["re"][0]) + list(r["im"][0]) + list(r["re"][1]) + list(r["im"][1])
            fh.write(" ".join(str(int(v)) for v in head + data) + "\n")
    np.save(outdir + "/truth.npy", np.array(truth, dtype=object), allow_pickle=True)


# -----------------------------------------------------------------------------
# Reference search, fixed-point chain
# -----------------------------------------------------------------------------
def clip16(v):
    return np.clip(v, -32768, 32767)


def round_away(x):
    return int(np.sign(x) * np.floor(abs(x) + 0.5))


def square(a, b):
    return clip16((a * a - b * b) >> 8), clip16((a * b) >> 7)


def fourth_powers(zr, zi):
    a, b = square(zr.astype(np.int64), zi.astype(np.int64))
    return square(a, b)


def lag_sums(p, history, window, first, last):
    """history: (2, 2, n) re/im of w for the valid non-trial cycles before
    the window, window: (2, 2, p * cycles) from window cycle 0 on."""
    stream = np.concatenate([history, window], axis=2)
    base = history.shape[2]
    wr, wi = stream[:, 0], stream[:, 1]
    sums = []
    idx = np.arange(base + first * p, base + (last + 1) * p)
    for m in LAGS:
        vr, vi = wr[:, idx - m], wi[:, idx - m]
        ur, ui = wr[:, idx], wi[:, idx]
        re = (ur * vr >> 12) + (ui * vi >> 12)
        im = (ui * vr >> 12) - (ur * vi >> 12)
        sums.append((int(np.sum(re)), int(np.sum(im))))
    return sums


def quarter(a, g):
    """cos(2 pi a / g) as sign and quarter-wave index."""
    a %= g
    if a <= g // 4:
        return 1, a
    if a <= g // 2:
        return -1, g // 2 - a
    if a <= 3 * g // 4:
        return -1, a - g // 2
    return 1, g - a


def search(sums):
    # one shift for all lags, from the highest magnitude bit of any component
    bits = 0
    for re, im in sums:
        for x in (re, im):
            bits |= x if x >= 0 else -x - 1
    shift = max(0, bits.bit_length() - 1 - 13)
    r = [(re >> shift, im >> shift) for re, im in sums]
    wmax = max(WEIGHTS)
    coarse_mag = [[round_away(4096 * w / wmax * np.cos(2 * np.pi * n / G_C))
                   for n in range(G_C // 4 + 1)] for w in WEIGHTS]
    coarse = []
    for i in range(-I_C, I_C + 1):
        total = 0
        for k, m in enumerate(LAGS):
            a = i * m
            sc, nc = quarter(a, G_C)
            ss, ns = quarter(a - G_C // 4, G_C)
            total += sc * ((r[k][0] * coarse_mag[k][nc]) >> 10)
            total += ss * ((r[k][1] * coarse_mag[k][ns]) >> 10)
        coarse.append(total)
    i_best = int(np.argmax(coarse)) - I_C
    rot = []
    for k, m in enumerate(LAGS):
        a = (i_best * m) % G_C
        c = round_away(4096 * np.cos(2 * np.pi * a / G_C))
        sn = round_away(4096 * np.sin(2 * np.pi * a / G_C))
        re, im = r[k]
        rot.append(((re * c + im * sn) >> 12, (im * c - re * sn) >> 12))
    fine = []
    for j in range(-J_F, J_F + 1):
        total = 0
        for k, m in enumerate(LAGS):
            w = WEIGHTS[k] / wmax
            cj = round_away(4096 * w * np.cos(2 * np.pi * abs(j) * m / G_F))
            sj = round_away(4096 * w * np.sin(2 * np.pi * abs(j) * m / G_F))
            total += (rot[k][0] * cj) >> 10
            total += int(np.sign(j)) * ((rot[k][1] * sj) >> 10)
        fine.append(total)
    j_best = int(np.argmax(fine)) - J_F
    g = i_best / G_C + j_best / G_F
    code = min(max(round_away(g * 2 ** 20), -(1 << 19)), (1 << 19) - 1)
    return code, dict(i=i_best, j=j_best, coarse=coarse, fine=fine, r=r)


def search_float(z, lead, p, first, last):
    """Double-precision periodogram on the same grid, for the offset figures."""
    w = (z / SYM_ONE) ** 4
    idx = np.arange((lead + first) * p, (lead + last + 1) * p)
    r = np.array([np.sum(w[:, idx] * np.conj(w[:, idx - m])) for m in LAGS])
    grid = [i / G_C + j / G_F for i in range(-I_C, I_C + 1) for j in range(-J_F, J_F + 1)]
    vals = [np.sum(np.array(WEIGHTS) * np.real(r * np.exp(-2j * np.pi * g * np.array(LAGS))))
            for g in grid]
    return int(round(grid[int(np.argmax(vals))] * 2 ** 20))


# -----------------------------------------------------------------------------
# NCO reference
# -----------------------------------------------------------------------------
class Nco:
    def __init__(self, p):
        self.p = p
        self.table = sin_table()

    def rotate(self, phi, f24, zr, zi):
        """Derotate one cycle's lanes, phi and f24 in 2^-24 turns."""
        out_r = []
        out_i = []
        for k in range(self.p):
            phase = (phi + k * f24) % (1 << 24)
            code = phase >> 14
            quad = code >> 8
            i = code & 255
            a, b = int(zr[k]), int(zi[k])
            if quad == 1:
                a, b = b, -a
            elif quad == 2:
                a, b = -a, -b
            elif quad == 3:
                a, b = -b, a
            c = self.table[255 - i]
            s = self.table[i]
            re = (a * c + b * s + 1024) >> 11
            im = (b * c - a * s + 1024) >> 11
            out_r.append(min(max(re, -2048), 2047))
            out_i.append(min(max(im, -2048), 2047))
        return out_r, out_i


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.groups = defaultdict(lambda: [0, 0])

    def __call__(self, group, ok, case, expected="", seen=""):
        if ok:
            self.passed += 1
            self.groups[group][0] += 1
        else:
            self.failed += 1
            self.groups[group][1] += 1
            print("FAIL %s: %s | expected %s | seen %s" % (group, case, expected, seen))


def parse_log(p, path):
    const, eq, out, evt = {}, {}, {}, {}
    end = None
    for line in open(path):
        f = line.split()
        if not f:
            continue
        if f[0] == "const":
            const = dict(zip(f[1::2], (int(x) for x in f[2::2])))
            continue
        t = int(f[1])
        if f[0] in ("eq", "out"):
            v = [int(f[2]), int(f[3], 16)] + [int(x) for x in f[4:]]
        else:
            v = [int(x) for x in f[2:]]
        if f[0] == "eq":
            eq[t] = v
        elif f[0] == "out":
            out[t] = v
        elif f[0] == "evt":
            evt[t] = v
        elif f[0] == "end":
            end = t
    return const, eq, out, evt, end


def check(p, outdir):
    tally = Tally()
    truth = np.load(outdir + "/truth.npy", allow_pickle=True)
    const, eq, out, evt, end = parse_log(p, outdir + "/freq.log")
    if end is None or not const:
        print("FAIL log incomplete")
        return False
    first, last, nco_valid = const["T_FRQ_FIRST"], const["T_FRQ_LAST"], const["T_NCO_VALID"]
    tally("const", const["LAT_NCO"] == LAT_NCO, "LAT_NCO", LAT_NCO, const["LAT_NCO"])
    nco = Nco(p)

    # out follows eq by LAT_NCO, trial cycles never leave
    bad_valid = []
    bad_sb = []
    for t in sorted(eq):
        e = eq[t]
        o = out.get(t + LAT_NCO)
        # cycles in flight across a reset are not logged through
        if o is None or any(u not in eq for u in range(t, t + LAT_NCO + 1)):
            continue
        expect_valid = e[0] == 1 and e[2] == 0
        if (o[0] == 1) != expect_valid:
            bad_valid.append(t)
        elif expect_valid and o[1] != e[1]:
            bad_sb.append(t)
    tally("stream", not bad_valid, "out.valid is eq.valid 5 cycles later, trial cycles dropped",
          "no mismatch", "eq cycles %s" % bad_valid[:6])
    tally("stream", not bad_sb, "out.sb is eq.sb 5 cycles later", "no mismatch",
          "eq cycles %s" % bad_sb[:6])
    trial_seen = [t for t in eq if eq[t][0] == 1 and eq[t][2] == 1]
    tally("stream", len(trial_seen) > 0, "trial cycles were driven", "> 0", len(trial_seen))

    report = []
    for tr in truth:
        c = tr["case"]
        label = c["label"]
        s = tr["start"]
        win = tr["win"]

        # window placement as driven
        if eq.get(s, [0, 0, 0, 0])[3] != 1:
            tally("stim", False, label, "window cycle 0 at %d" % s, eq.get(s))
            continue

        # a window cut by a reset gives no estimate
        if c["reset_at"] is not None:
            pulses = [v for v in evt if s <= v <= s + win + 10 and evt[v][0] == 1]
            tally("reset", not pulses, label + " no frq_valid for a window cut by reset",
                  "none", pulses)
            continue

        # estimate against the fixed-point chain
        z = tr["z"]
        lead_len = tr["lead"] * p
        zr, zi = z.real.astype(np.int64), z.imag.astype(np.int64)
        wr, wi = fourth_powers(zr, zi)
        fourth = np.stack([wr, wi], axis=1)
        sums = lag_sums(p, fourth[:, :, :lead_len], fourth[:, :, lead_len:], first, last)
        ref_code, info = search(sums)
        t_nco = s + nco_valid
        vt = evt.get(t_nco + 1)
        seen_code = vt[1] if vt is not None else None
        tally("estimate", seen_code == ref_code, label, "%d (i %d, j %d)" %
              (ref_code, info["i"], info["j"]), seen_code)

        # the chain against the double-precision search and the true offset
        true_code = tr["f"] * 2 ** 22
        float_code = search_float(z, tr["lead"], p, first, last)
        if c["snr"] is None and c["payload_ghz"] is None and c["amp"] == 1.0:
            expect = int(np.clip(np.rint(true_code / 2048) * 2048, -G_MAX * 2 ** 20,
                                 G_MAX * 2 ** 20))
            tally("estimate", ref_code == expect, label + " chain on the nearest grid point",
                  expect, ref_code)
        report.append("%-20s true %9.0f  double %8d  chain %8d  seen %s" %
                      (label, true_code, float_code, ref_code, seen_code))

        # register timeline: prior, estimate, feedback
        prior = tr["prior"] if (c["prior_enable"] and c["prior_valid"]) else 0
        reg = prior << REG_FRAC
        est = (seen_code if seen_code is not None else ref_code) << REG_FRAC
        reg_at = {}
        for w in range(win):
            reg_at[w] = reg if w < nco_valid else est
        pulses = [v for v in evt if s <= v <= s + win + 10 and evt[v][0] == 1]
        tally("register", pulses == [t_nco], label + " frq_valid with window cycle %d on eq"
              % nco_valid, [t_nco], pulses)
        # the register is written at the end of the cycle named, so evt shows it two later
        v_before = evt.get(s + 2)
        tally("register", v_before is not None and v_before[1] == prior,
              label + " frq_value at the prior two cycles after window cycle 0", prior,
              v_before[1] if v_before else None)

        # feedback, accepted after the estimate with the window's epoch
        fb_first = None
        value = est
        ffb_checks = []
        for cyc, off, delta in c["ffb"]:
            accepted = c["track"] and off == 0 and cyc >= nco_valid
            if accepted:
                value += delta << (REG_FRAC - c["track_shift"])
                value = min(max(value, -(1 << (REG_W - 1))), (1 << (REG_W - 1)) - 1)
                if fb_first is None:
                    fb_first = cyc
            ffb_checks.append((cyc, (value if cyc >= nco_valid else reg) >> REG_FRAC))
        for cyc, expect in ffb_checks:
            seen = evt.get(s + cyc + 4)
            tally("feedback", seen is not None and seen[1] == expect,
                  label + " frq_value after ffb at window cycle %d" % cyc, expect,
                  seen[1] if seen else None)
        if c["ffb"]:
            pre_value = evt.get(s + c["ffb"][0][0])
            pre_expect = (prior if c["ffb"][0][0] <= nco_valid else est >> REG_FRAC)
            tally("feedback", pre_value is not None and pre_value[1] == pre_expect,
                  label + " frq_value before the first ffb", pre_expect,
                  pre_value[1] if pre_value else None)

        # NCO data, bit-exact while the frequency is known to the cycle
        phi = 0
        bad_data = []
        bad_rot = []
        bad_step = []
        for w in range(win):
            o = out.get(s + w + LAT_NCO)
            if o is None or o[0] != 1:
                bad_rot.append(w)
                continue
            if o[4] != int(w >= nco_valid):
                bad_step.append(w)
            exact = fb_first is None or w <= fb_first
            f24 = signed(reg_at[w] >> (REG_FRAC + 22 - 24), 40)
            if exact:
                if o[2] != (phi >> 8) or o[3] != reg_at[w] >> REG_FRAC:
                    bad_rot.append(w)
                zr = z.real[:, (tr["lead"] + w) * p:(tr["lead"] + w + 1) * p]
                zi = z.imag[:, (tr["lead"] + w) * p:(tr["lead"] + w + 1) * p]
                got = np.array(o[5:5 + 4 * p]).reshape(4, p)
                for pol in range(2):
                    er, ei = nco.rotate(phi, f24, zr[pol], zi[pol])
                    if list(got[2 * pol]) != er or list(got[2 * pol + 1]) != ei:
                        bad_data.append((w, pol))
            phi = (phi + p * f24) % (1 << 24)
        tally("nco", not bad_rot, label + " rot.phase and rot.freq", "model",
              "window cycles %s" % bad_rot[:6])
        tally("nco", not bad_data, label + " derotated lanes bit-exact", "model",
              "window cycle, polarization %s" % bad_data[:6])
        tally("nco", not bad_step, label + " rot.step_valid from window cycle %d" % nco_valid,
              "low before, high from", "wrong in window cycles %s" % bad_step[:6])

        # phase continuity from rot after feedback, every window cycle
        jumps = []
        for w in range(win - 1):
            a = out.get(s + w + LAT_NCO)
            b = out.get(s + w + 1 + LAT_NCO)
            if a is None or b is None:
                continue
            step = (b[2] - a[2]) % 65536
            expect = (p * a[3] / 64.0) % 65536
            diff = (step - expect + 32768) % 65536 - 32768
            if abs(diff) > p / 64.0 + 2:
                jumps.append((w, diff))
        tally("nco", not jumps, label + " phase continuous across cycles", "step P f",
              "%s" % jumps[:4])

    print("\n".join(report))
    for group, (ok, bad) in sorted(tally.groups.items()):
        print("%-10s passed %4d failed %4d" % (group, ok, bad))
    print("osd_freq P=%d: %d passed, %d failed" % (p, tally.passed, tally.failed))
    return tally.failed == 0


if __name__ == "__main__":
    if sys.argv[1] == "gen":
        generate(int(sys.argv[2]), sys.argv[3])
    else:
        sys.exit(0 if check(int(sys.argv[2]), sys.argv[3]) else 1)
