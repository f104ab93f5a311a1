#!/usr/bin/env python3
# =============================================================================
# osd_carrier_ref.py : carrier recovery stimulus, reference and checker
# =============================================================================
"""Usage: osd_carrier_ref.py gen P PROFILE OUTDIR | check P OUTDIR"""

import sys
from collections import defaultdict
from math import erfc, sqrt

import numpy as np

SYM_ONE = 512
PRE_CYCLES = 32
LAT_CARRIER = 24
LAT_ERR = 21
LAT_FFB = 20
QPSK_LEVEL = 362
QAM_INNER = 162
QAM_OUTER = 486
QAM_THRESHOLD = 324
FAIL_KINDS = ("sync_fail", "no_preamble", "corrupt")
DEGENERATE_KINDS = ("line", "point")
SLIP_KINDS = ("slip", "qam_slip")
SEEDS = dict(PRE_X=0x7B3D, PRE_Y=0x1C6A, PIL_X=0x5E21, PIL_Y=0x33F4)
DEFAULT_CFG = dict(sync_min=0x4000, vv_half=4, freq_fb_shift=2, slip_pilots=2, llr_scale_man=0,
                   bps_half=6)


# -----------------------------------------------------------------------------
# Sequences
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


def qpsk(bits0, bits1):
    return ((1 - 2 * bits0) + 1j * (1 - 2 * bits1)) / np.sqrt(2)


def qam16(bits):
    return ((1 - 2 * bits[0]) * (1 + 2 * bits[2]) +
            1j * (1 - 2 * bits[1]) * (1 + 2 * bits[3])) / np.sqrt(10)


def slice_level(v, data16):
    sign = -1 if v < 0 else 1
    if not data16:
        return sign * QPSK_LEVEL
    return sign * (QAM_OUTER if abs(v) >= QAM_THRESHOLD else QAM_INNER)


def decide(u, data16):
    return complex(slice_level(u.real, data16), slice_level(u.imag, data16))


def near_boundary(u, margin=2):
    return any(abs(v) <= margin or abs(abs(v) - QAM_THRESHOLD) <= margin
               for v in (u.real, u.imag))


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def burst_plan(p, profile, rng):
    plans = []
    det_choices = list(range(32, 2 * p + 32, 2))

    # the later cases draw from their own generator, so the earlier ones keep their stimulus
    extra = np.random.default_rng(3000 + p)

    def base(gen=rng, **kw):
        b = dict(L=48, det=int(gen.choice(det_choices)), e=0, swap=0, kx=0, ky=0,
                 f=gen.uniform(-1e-3, 1e-3), lw=500e3, snr=20.0, kind="sync",
                 cfg=dict(DEFAULT_CFG), trunc=None, slip=None, reorder=None, early=None,
                 fmt=0, chirp=0.0)
        b.update(kw)
        return b

    if profile == "full":
        offsets = list(range(-16, 17))
    else:
        offsets = [-16, -9, -1, 0, 5, 16]
    combo = 0
    for swap in (0, 1):
        for e in offsets:
            plans.append(base(e=e, swap=swap, kx=combo % 4, ky=(combo // 4) % 4))
            combo += 1
    # phase continuity with a larger residual offset and linewidth
    for k in range(3):
        plans.append(base(L=64 if p == 64 else 100, e=int(rng.integers(-16, 17)),
                          f=(-1) ** k * 2.5e-3, lw=2e6, kind="phase", kx=k, ky=3 - k))
    # noise estimate at several SNRs
    for snr in (10.0, 14.0):
        plans.append(base(snr=snr, kind="noise", e=int(rng.integers(-16, 17))))
    # manual LLR scale
    cfg = dict(DEFAULT_CFG)
    cfg["llr_scale_man"] = 0x0123
    plans.append(base(kind="man_scale", cfg=cfg))
    # sync failure by threshold, then by a burst without its preamble
    cfg = dict(DEFAULT_CFG)
    cfg["sync_min"] = 0xFFFF
    plans.append(base(kind="sync_fail", cfg=cfg, e=3))
    cfg = dict(DEFAULT_CFG)
    cfg["sync_min"] = 0x6000
    plans.append(base(kind="no_preamble", cfg=cfg))
    # a good burst right after the failures
    plans.append(base(kind="sync", e=-5, swap=1, kx=1, ky=2))
    # truncation from window cycle 40
    plans.append(base(kind="trunc", trunc=40, e=2))
    # quarter-turn slip on output X in the payload
    slip_len = 48 if p == 64 else 130
    plans.append(base(kind="slip", L=slip_len, slip=300, e=-7, lw=0.0, f=0.0))
    # equalizer outputs exchanged in the payload, found again by the pilots
    plans.append(base(kind="reorder", L=48 if p == 64 else 145, reorder=200, e=4, lw=0.0,
                      f=0.0, kx=1, ky=3))
    # one equalizer output a symbol early, as half-symbol DGD can leave it
    for early, e, swap in ((1, 0, 0), (0, 5, 1), (1, -16, 0), (0, 16, 0), (1, 9, 1)):
        plans.append(base(extra, kind="skew", early=early, e=e, swap=swap, kx=early, ky=2))
    # degenerate preambles must not lock, a corrupted one must fail frame sync
    plans.append(base(extra, kind="line", e=2))
    plans.append(base(extra, kind="point", e=-3))
    cfg = dict(DEFAULT_CFG)
    cfg["sync_min"] = 0x6000
    plans.append(base(extra, kind="corrupt", e=6, cfg=cfg))
    plans.append(base(extra, kind="sync", e=1, swap=0, kx=3, ky=1))

    # 16QAM payloads, each ending inside a sub-block
    qam = np.random.default_rng(5000 + p)
    qam_len = 64 if p == 64 else 120
    for e, swap, kx, ky in ((3, 0, 0, 1), (-6, 1, 2, 3), (13, 0, 3, 0)):
        plans.append(base(qam, kind="qam", fmt=1, L=qam_len, snr=22.0, e=e, swap=swap, kx=kx,
                          ky=ky))
    # frequency ramp and phase noise across lanes, cycles and the switch to the search
    for k in range(2):
        plans.append(base(qam, kind="qam_phase", fmt=1, L=qam_len, snr=24.0, e=(5, -11)[k],
                          f=(-1) ** k * 1e-3, chirp=(-1) ** (k + 1) * 2e-3 / (qam_len * p),
                          lw=500e3, kx=k, ky=2 + k))
    # half-width 2 and 15 sub-blocks, the latter limited to P / 4 at P = 8
    for half, e in ((2, 7), (15, -2)):
        cfg = dict(DEFAULT_CFG)
        cfg["bps_half"] = half
        plans.append(base(qam, kind="qam_window", fmt=1, L=qam_len, snr=22.0, e=e, cfg=cfg,
                          kx=1, ky=1))
    # quarter-turn step on output X, corrected by the pilots
    plans.append(base(qam, kind="qam_slip", fmt=1, L=48 if p == 64 else 130, slip=300, e=9,
                      snr=24.0, lw=0.0, f=0.0, kx=2, ky=0))
    # back to QPSK after the 16QAM bursts
    plans.append(base(qam, kind="sync", e=-4, swap=1, kx=0, ky=3))
    # one output a symbol early, so the two outputs class their positions apart
    for early, e, swap in ((1, 4, 0), (0, -9, 1)):
        plans.append(base(qam, kind="qam_skew", fmt=1, L=qam_len, snr=22.0, early=early, e=e,
                          swap=swap, kx=early, ky=3))
    return plans


def generate(p, profile, outdir):
    rng = np.random.default_rng(1000 + p)
    plans = burst_plan(p, profile, rng)
    pre_len = PRE_CYCLES * p
    pre = [lfsr_symbols(SEEDS["PRE_X"], pre_len), lfsr_symbols(SEEDS["PRE_Y"], pre_len)]
    truth = []
    guard = 40
    t = 10
    rot_freq = int(rng.integers(-200000, 200000))
    rot_phase_acc = float(rng.integers(0, 65536))
    lines = []
    # idle lead-in
    idle_z = np.zeros((2, p), dtype=complex)
    for _ in range(t):
        lines.append(cycle_line(p, 0, None, 0, 0, idle_z))
    epoch = 0
    for index, b in enumerate(plans):
        L = b["L"]
        c = b["det"] // 2
        q0 = c + b["e"]
        npay = (L - PRE_CYCLES) * p
        win = L + -(-32 // p)
        total = win + guard
        npos = total * p
        # transmitted symbols of both polarizations
        tx = np.zeros((2, L * p), dtype=complex)
        pil = [lfsr_symbols(SEEDS["PIL_X"], npay // 64 + 1),
               lfsr_symbols(SEEDS["PIL_Y"], npay // 64 + 1)]
        for pol in range(2):
            if b["fmt"]:
                pay = qam16(rng.integers(0, 2, size=(4, npay)))
            else:
                bits = rng.integers(0, 2, size=(2, npay))
                pay = qpsk(bits[0], bits[1])
            pay[::64] = pil[pol][: len(pay[::64])]
            if b["kind"] == "no_preamble":
                tb = rng.integers(0, 2, size=(2, pre_len))
                tx[pol, :pre_len] = qpsk(tb[0], tb[1])
            elif b["kind"] == "line":
                # binary phase on the diagonal, a line in Stokes space
                tx[pol, :pre_len] = np.sign(pre[pol].real) * (1 + 1j) / np.sqrt(2)
            elif b["kind"] == "point":
                tx[pol, :pre_len] = (1 + 1j) / np.sqrt(2)
            elif b["kind"] == "corrupt":
                tb = rng.integers(0, 2, size=(2, pre_len))
                hit = rng.random(pre_len) < 0.75
                tx[pol, :pre_len] = np.where(hit, qpsk(tb[0], tb[1]), pre[pol])
            else:
                tx[pol, :pre_len] = pre[pol]
            tx[pol, pre_len:] = pay
        # channel per equalizer output
        # phase noise per symbol as at the product symbol rate, in every build
        rate = 25.6e9
        walk = np.cumsum(rng.normal(scale=np.sqrt(2 * np.pi * b["lw"] / rate), size=npos))
        walk /= 2 * np.pi
        j = np.arange(npos)
        sigma = np.sqrt(10 ** (-b["snr"] / 10) / 2)
        z = np.zeros((2, npos), dtype=complex)
        ideal = np.zeros((2, npos), dtype=complex)
        thetas = np.zeros((2, npos))
        kq = (b["kx"], b["ky"])
        for out in range(2):
            src = out if not b["swap"] else 1 - out
            theta = kq[out] / 4 + rng.uniform(-1 / 16, 1 / 16) + b["f"] * j + walk
            if b["chirp"]:
                theta = theta + 0.5 * b["chirp"] * j.astype(float) ** 2
            if b["slip"] is not None and out == 0:
                theta = theta + 0.25 * (j >= q0 + pre_len + b["slip"])
            thetas[out] = theta
            sig = np.zeros(npos, dtype=complex)
            q0_out = q0 - int(b["early"] == out)
            inside = (j >= q0_out) & (j < q0_out + L * p)
            sig[inside] = tx[src, j[inside] - q0_out]
            ideal[out] = sig * np.exp(2j * np.pi * theta)
            noise = sigma * (rng.normal(size=npos) + 1j * rng.normal(size=npos))
            z[out] = ideal[out] + noise
        if b["reorder"] is not None:
            cut = j >= q0 + pre_len + b["reorder"]
            for arr in (z, ideal, thetas):
                arr[:, cut] = arr[::-1, cut]
        zq = np.clip(np.rint(z * SYM_ONE), -2047, 2047)
        zq = zq.real.astype(np.int64) + 1j * zq.imag.astype(np.int64)
        epoch = (epoch + 1) % 16
        rot_phase = []
        for n in range(total):
            sb = None
            if n < win:
                sb = dict(active=1, first=int(n == 0), last=int(n == win - 1),
                          trunc=int(b["trunc"] is not None and n >= b["trunc"]), cycle=n,
                          onu=index & 0xFF, tag=(index * 3) & 0xFF, length=L, fmt=b["fmt"],
                          slot=index % 16, det_sample=b["det"], epoch=epoch)
            phase_code = int(round(rot_phase_acc)) % 65536
            rot_phase.append(phase_code)
            cfgline = b["cfg"] if n == 0 else None
            lines.append(cycle_line(p, 1, sb, phase_code, rot_freq,
                                    zq[:, n * p:(n + 1) * p], cfgline))
            rot_phase_acc += p * rot_freq / 64.0
        truth.append(dict(start=t + 1, L=L, det=b["det"], c=c, e=b["e"], q0=q0, swap=b["swap"],
                          kx=b["kx"], ky=b["ky"], f=b["f"], snr=b["snr"], kind=b["kind"],
                          cfg=b["cfg"], trunc=b["trunc"], slip=b["slip"], win=win,
                          reorder=b["reorder"], early=b["early"], fmt=b["fmt"],
                          chirp=b["chirp"],
                          total=total, epoch=epoch, tx=tx, z=zq, ideal=ideal, theta=thetas,
                          rot_phase=np.array(rot_phase), rot_freq=rot_freq))
        t += total
    with open(outdir + "/stim.txt", "w") as f:
        f.write("\n".join(lines) + "\n")
    np.save(outdir + "/truth.npy", np.array(truth, dtype=object), allow_pickle=True)


def cycle_line(p, valid, sb, phase, freq, z, cfg=None):
    head = ""
    if cfg is not None:
        head = "cfg %d %d %d %d %d %d\n" % (cfg["sync_min"], cfg["vv_half"],
                                           cfg["freq_fb_shift"], cfg["slip_pilots"],
                                           cfg["llr_scale_man"], cfg["bps_half"])
    if sb is None:
        sbf = [0] * 12
    else:
        sbf = [sb[k] for k in ("active", "first", "last", "trunc", "cycle", "onu", "tag",
                               "length", "fmt", "slot", "det_sample", "epoch")]
    vals = []
    for part in (z[0].real, z[0].imag, z[1].real, z[1].imag):
        vals.extend(int(v) for v in part)
    return head + "c %d %s %d %d %s" % (valid, " ".join(map(str, sbf)), phase, freq,
                                        " ".join(map(str, vals)))


# -----------------------------------------------------------------------------
# Frame sync by the rule of the section
# -----------------------------------------------------------------------------
def sat(v, lim):
    return np.clip(v, -lim, lim)


def approx_mag(re, im):
    a, b = abs(re), abs(im)
    return np.maximum(a, b) + np.minimum(a, b) // 2


def frame_sync(p, z, c, sync_min):
    """z: integer complex arrays of both outputs by window position."""
    pre_len = PRE_CYCLES * p
    pre = [lfsr_symbols(SEEDS["PRE_X"], pre_len), lfsr_symbols(SEEDS["PRE_Y"], pre_len)]
    steps = []
    for s in range(2):
        ratio = pre[s][1:] / pre[s][:-1]
        steps.append(np.concatenate([[0], np.rint(ratio.real) + 1j * np.rint(ratio.imag)]))
    j = np.arange(c + 19, 20 * p)
    d = []
    for out in range(2):
        zr, zi = z[out].real.astype(np.int64), z[out].imag.astype(np.int64)
        pr = zr[j] * zr[j - 1] + zi[j] * zi[j - 1]
        pi = zi[j] * zr[j - 1] - zr[j] * zi[j - 1]
        d.append(sat(pr >> 12, 511) + 1j * sat(pi >> 12, 511))
    energy = int(sum(np.sum(approx_mag(dd.real.astype(np.int64), dd.imag.astype(np.int64)))
                     for dd in d))

    # output p against sequence s at every offset
    corr = {}
    for e in range(-18, 19):
        idx = j - c - e
        ok = (idx >= 1) & (idx <= pre_len - 1)
        for out in range(2):
            for seq in range(2):
                dref = np.zeros(len(j), dtype=complex)
                dref[ok] = steps[seq][idx[ok]]
                corr[(out, seq, e)] = np.sum(d[out] * np.conj(dref))

    def mag(v):
        return int(approx_mag(int(round(v.real)), int(round(v.imag))))

    # candidates per position f of the later output, in tie order
    metric = {}
    for f in range(-18, 19):
        best = None
        for order in (0, 1):
            for k in (0, 1, 2):
                if k and f - 1 < -18:
                    continue
                ex = f - 1 if k == 1 else f
                ey = f - 1 if k == 2 else f
                sx, sy = (0, 1) if order == 0 else (1, 0)
                m = mag(corr[(0, sx, ex)] + corr[(1, sy, ey)])
                if best is None or m > best[0]:
                    best = (m, order, k)
        metric[f] = best
    f_win = max(range(-18, 19), key=lambda f: (metric[f][0], -f))
    m_win, order, k = metric[f_win]
    runner = max(metric[f][0] for f in range(-18, 19) if abs(f - f_win) >= 2)
    shift = 7 if p == 64 else 4
    lhs = m_win * 2 ** (16 - shift)
    rhs = sync_min * (energy >> shift)
    ok = energy > 0 and lhs >= rhs and m_win >= 2 * runner
    second = max(metric[f][0] for f in range(-18, 19) if f != f_win)
    return dict(ok=ok, q0=c + f_win, swap=order, skew=k,
                early=None if k == 0 else (0 if k == 1 else 1),
                margin_win=(m_win - second) / max(m_win, 1),
                margin_thr=abs(lhs - rhs) / max(rhs, 1),
                margin_runner=abs(m_win - 2 * runner) / max(2 * runner, 1),
                ratio=m_win / max(runner, 1))


def estimate_cycles(t_nco):
    """Quadrant and noise window cycles, ending no later than window cycle 29."""
    for count in (4, 2, 1):
        if t_nco + count - 1 <= 29:
            return count
    return 0


# -----------------------------------------------------------------------------
# Blind phase search
# -----------------------------------------------------------------------------
SEARCH_PHASES = 16
SEARCH_COS = (256, 255, 251, 245, 237, 226, 213, 198, 181, 162, 142, 121, 98, 74, 50, 25)
SEARCH_SIN = (0, 25, 50, 74, 98, 121, 142, 162, 181, 198, 213, 226, 237, 245, 251, 255)


def search_metrics(z, data16):
    """Metric m of every position at every test phase, shape (positions, 16)."""
    zr = z.real.astype(np.int64)
    zi = z.imag.astype(np.int64)
    out = np.zeros((len(zr), SEARCH_PHASES), dtype=np.int64)
    for k in range(SEARCH_PHASES):
        c, s = SEARCH_COS[k], SEARCH_SIN[k]
        m = 0
        for part in ((zr * c + zi * s + 128) >> 8, (zi * c - zr * s + 128) >> 8):
            a = np.abs(part)
            level = np.where(data16, np.where(a < QAM_THRESHOLD, QAM_INNER, QAM_OUTER),
                             QPSK_LEVEL)
            m = m + np.minimum(np.abs(a - level), 255) ** 2
        out[:, k] = m
    return out


def search_phases(p, b, src, q_src, half, t_nco):
    """Winning test phase and window sums of every sub-block of one output."""
    z = b["z"][src]
    j = np.arange(len(z))
    n = j - q_src - PRE_CYCLES * p
    data16 = bool(b["fmt"]) & (n >= 0) & (n < (b["L"] - PRE_CYCLES) * p) & (n % 64 != 0)
    sums = search_metrics(z, data16).reshape(-1, 4, SEARCH_PHASES).sum(axis=1) >> 4
    blk = np.arange(len(sums))
    live = (blk * 4 >= t_nco * p) & (blk * 4 + 3 < q_src + b["L"] * p)
    if b["trunc"] is not None:
        live &= blk * 4 < b["trunc"] * p
    sums[~live] = 0
    h = min(half, 15, p // 4)
    padded = np.concatenate([np.zeros((h, SEARCH_PHASES), dtype=np.int64), sums,
                             np.zeros((h, SEARCH_PHASES), dtype=np.int64)])
    window = sum(padded[d:d + len(sums)] for d in range(2 * h + 1))
    return np.argmin(window, axis=1), window, h


def check_search(tally, group, stim, p, b, residual, q0, order, early, t_nco):
    """Applied phase of every sub-block from window cycle 32 against the search."""
    applied = defaultdict(list)
    for pos, pol, u, z, theta in residual:
        if abs(z) < 200 or abs(u) < 200:
            continue
        src = pol if order == 0 else 1 - pol
        applied[(src, pos // 4)].append((np.angle(u / z) / (2 * np.pi), theta))
    first = PRE_CYCLES * p // 4
    wrong = []
    tail = []
    checked = 0
    tail_checked = 0
    for src in range(2):
        q_src = q0 - int(early == src)
        best, window, h = search_phases(p, b, src, q_src, b["cfg"]["bps_half"], t_nco)
        last_blk = (q_src + b["L"] * p) // 4 - 1
        for blk in range(first, last_blk + 1):
            seen = applied.get((src, blk))
            if not seen:
                continue
            k = best[blk]
            miss = abs(((-seen[0][0] - k / 64) + 0.125) % 0.25 - 0.125)
            checked += 1
            tail_checked += int(blk + h > last_blk)
            if miss > 0.002:
                wrong.append((src, blk * 4 // p, blk * 4 % p, k, round(miss, 4)))
                if blk + h > last_blk:
                    tail.append(blk)
        # switch from Viterbi-Viterbi to the search
        before = applied.get((src, first - 1))
        after = applied.get((src, first))
        if before and after:
            step = abs(((after[0][0] - before[0][0]) + (after[0][1] - before[0][1]) + 0.5) % 1.0
                       - 0.5)
            tally(group, step <= 1 / 32, "no phase jump at window cycle 32", stim +
                  " output %d" % src, "<= 1/32 turn", "%.4f turn" % step)
    tally(group, checked > 0 and not wrong, "search phase of every sub-block", stim,
          "k / 64 turn of the reference within 0.002 turn (%d sub-blocks)" % checked,
          "%d differ, first (output, cycle, lane, k, miss) %s" % (len(wrong), wrong[:3]))
    tally(group, tail_checked > 0 and not tail, "search phase where the window reaches past "
          "the burst end", stim, "as the reference (%d sub-blocks)" % tail_checked,
          "%d differ" % len(tail))


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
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


def parse_log(p, path):
    out, evt, err, ffb, inp, const = {}, {}, {}, {}, {}, {}
    end = None
    for line in open(path):
        f = line.split()
        if not f:
            continue
        t = int(f[1]) if len(f) > 1 and f[0] != "const" else 0
        if f[0] == "out":
            v = [int(x) for x in f[2:]]
            out[t] = v
        elif f[0] == "evt":
            evt[t] = [int(x) for x in f[2:]]
        elif f[0] == "err":
            err[t] = [int(x) for x in f[2:]]
        elif f[0] == "ffb":
            ffb[t] = [int(x) for x in f[2:]]
        elif f[0] == "in":
            inp[t] = [int(x) for x in f[2:]]
        elif f[0] == "end":
            end = t
        elif f[0] == "const":
            const.update(zip(f[1::2], (int(x) for x in f[2::2])))
    return out, evt, err, ffb, inp, end, const


def signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def check(p, outdir):
    tally = Tally()
    truth = list(np.load(outdir + "/truth.npy", allow_pickle=True))
    out, evt, err, ffb, inp, end, const = parse_log(p, outdir + "/carrier.log")
    tally("run", end is not None and "T_NCO_VALID" in const, "run completed", "",
          "end line and constants", "none")
    t_nco = const.get("T_NCO_VALID", 24)
    ng = min(p, 16)
    pre_len = PRE_CYCLES * p

    # out mirrors in, 24 cycles later
    bad = [t for t in inp if inp[t][0] and (t + LAT_CARRIER not in out or
                                             out[t + LAT_CARRIER][0:2] != inp[t][0:2])]
    tally("latency", not bad, "out.valid and out.sb follow in by 24 cycles",
          "every cycle", "equal", "first mismatch at in cycle %s" % (bad[0] if bad else "-"))

    for b in truth:
        group = b["kind"]
        stim = "burst at %d e=%d c=%d swap=%d quadrants=(%d,%d)" % (
            b["start"], b["e"], b["c"], b["swap"], b["kx"], b["ky"])
        L, q0_true, c = b["L"], b["q0"], b["c"]
        npay = (L - PRE_CYCLES) * p
        cfg = b["cfg"]
        zwin = b["z"]

        # frame sync by the rule
        ref = frame_sync(p, zwin, c, cfg["sync_min"])
        expect_ok = ref["ok"]
        t_sync = b["start"] + t_nco + LAT_CARRIER
        ev = evt.get(t_sync)
        if ev is None:
            tally(group, False, "events logged", stim, "beat of window cycle T", "none")
            continue
        sync_done, sync_ok, swap = ev[0], ev[1], ev[2]
        tally(group, sync_done == 1, "car_sync_done with window cycle %d" % t_nco, stim, 1,
              sync_done)
        if b["early"] is not None:
            stim += " early output %d" % b["early"]
        if ref["margin_thr"] > 0.02 and ref["margin_runner"] > 0.02:
            tally(group, sync_ok == int(expect_ok), "car_sync_ok by the rule", stim,
                  "%d (M / R %.2f)" % (int(expect_ok), ref["ratio"]), sync_ok)
        if expect_ok and ref["margin_win"] > 0.02:
            tally(group, swap == ref["swap"], "car_swap", stim, ref["swap"], swap)
        if b["kind"] not in FAIL_KINDS + DEGENERATE_KINDS:
            tally(group, expect_ok and ref["q0"] == q0_true and ref["swap"] == b["swap"] and
                  ref["early"] == b["early"], "reference sync finds the true start", stim,
                  (q0_true, b["swap"], b["early"]),
                  (ref["q0"], ref["swap"], ref["early"], expect_ok))
        ok_hw = sync_ok == 1
        q0 = ref["q0"] if ok_hw else c
        order = swap if ok_hw else 0
        if b["kind"] not in DEGENERATE_KINDS:
            tally(group, bool(ok_hw) == (b["kind"] not in FAIL_KINDS),
                  "sync outcome for this stimulus", stim, int(b["kind"] not in FAIL_KINDS),
                  sync_ok)

        # a line or point preamble never locks, whatever frame sync decided
        if b["kind"] in DEGENERATE_KINDS:
            locked = [t - b["start"] - LAT_CARRIER
                      for t in range(b["start"] + 1 + LAT_CARRIER, b["start"] + b["total"] +
                                     LAT_CARRIER) if t in evt and evt[t][6] == 1]
            tally(group, not locked, "degenerate preamble does not lock", stim,
                  "car_locked low, sync %d" % sync_ok, "locked from window cycle %s" %
                  (locked[:1]))
            if ok_hw:
                continue

        # framing, beat by beat
        frame_bad = []
        symbol_errors = []
        count = 0
        firsts = []
        lasts = []
        zero_bad = []
        scale_vals = set()
        residual = []
        last_live = L + (c + 17) // p
        for n in range(b["total"]):
            t_out = b["start"] + n + LAT_CARRIER
            if t_out not in out:
                frame_bad.append(n)
                continue
            v = out[t_out]
            beat = decode_out(p, v)
            pos = n * p + np.arange(p)
            nsym = pos - q0 - pre_len
            exp_valid = (nsym >= 0) & (nsym < npay)
            exp_pilot = exp_valid & (nsym % 64 == 0)
            if n <= last_live:
                if not (np.array_equal(beat["sym_valid"], exp_valid.astype(int)) and
                        np.array_equal(beat["pilot"], exp_pilot.astype(int))):
                    frame_bad.append(n)
                if beat["first"] != int(bool(np.any(exp_valid & (nsym == 0)))):
                    frame_bad.append(n)
                if beat["last"] != int(bool(np.any(exp_valid & (nsym == npay - 1)))):
                    frame_bad.append(n)
            count += int(np.sum(beat["sym_valid"])) if n <= last_live else 0
            if beat["first"]:
                firsts.append(n)
            if beat["last"]:
                lasts.append(n)
            exp_zero = (b["trunc"] is not None and n >= b["trunc"]) or \
                (not ok_hw and n >= t_nco)
            if n <= last_live and exp_valid.any() and beat["zero"] != int(exp_zero):
                zero_bad.append(n)
            if n >= 31 and exp_valid.any():
                scale_vals.add(beat["scale"])
            # recovered symbols against the transmitted ones
            if ok_hw and not exp_zero and n >= 31:
                for k in np.nonzero((pos >= q0) & (pos < q0 + L * p))[0]:
                    i = pos[k] - q0
                    for pol in range(2):
                        u = beat["sym"][pol][k]
                        s = b["tx"][pol, i]
                        data16 = b["fmt"] and i >= pre_len and (i - pre_len) % 64 != 0
                        if data16:
                            if decide(u, True) != decide(s * SYM_ONE, True):
                                symbol_errors.append((n, k, pol, i))
                        elif np.sign(u.real) != np.sign(s.real) or \
                                np.sign(u.imag) != np.sign(s.imag):
                            symbol_errors.append((n, k, pol, i))
                        src = pol if order == 0 else 1 - pol
                        # a delayed output holds the symbol one position earlier
                        at = pos[k] - int(ref["early"] == src)
                        residual.append((at, pol, u, b["z"][src, at],
                                         b["theta"][src, at]))
        tally(group, not frame_bad, "sym_valid, pilot, first and last marks", stim,
              "payload at q0 + 32 P", "bad beats %s" % sorted(set(frame_bad))[:6])
        tally(group, count == npay, "payload count (L - 32) P", stim, npay, count)
        tally(group, len(firsts) == 1 and len(lasts) == 1, "one first and one last beat", stim,
              "1 and 1", "%d and %d" % (len(firsts), len(lasts)))
        tally(group, not zero_bad, "zero flag", stim,
              "trunc from %s, sync fail from %d" % (b["trunc"], t_nco),
              "bad beats %s" % zero_bad[:6])

        # phase continuity, and hard decisions
        if b["kind"] in SLIP_KINDS:
            jump = pre_len + b["slip"]
            settle = jump + (max(cfg["slip_pilots"], 1) + 1) * 64 + 3 * p
            late = [e for e in symbol_errors if e[3] >= settle]
            early = [e for e in symbol_errors if e[3] < jump]
            tally(group, not late and not early, "errors only between slip and correction",
                  stim, "none before %d or after %d" % (jump, settle),
                  "%d before, %d after" % (len(early), len(late)))
            slips = sum(evt[t][3] for t in range(b["start"] + LAT_CARRIER,
                                                 b["start"] + b["total"] + LAT_CARRIER)
                        if t in evt)
            tally(group, slips == 1, "one slip pulse", stim, 1, slips)
        elif b["kind"] == "reorder":
            jump = pre_len + b["reorder"]
            settle = jump + 8 * 64 + 3 * p
            late = [e for e in symbol_errors if e[3] >= settle]
            early = [e for e in symbol_errors if e[3] < jump]
            tally(group, not late and not early, "errors only between exchange and correction",
                  stim, "none before %d or after %d" % (jump, settle),
                  "%d before, %d after" % (len(early), len(late)))
            last = evt.get(b["start"] + min(last_live, b["win"] - 1) + LAT_CARRIER)
            tally(group, last is not None and last[2] == 1 - b["swap"],
                  "car_swap toggled by the pilots", stim, 1 - b["swap"],
                  last[2] if last else "none")
        elif ok_hw and b["kind"] != "no_preamble":
            # QPSK symbol error rate of the channel, twice the bit error rate
            ser = erfc(sqrt(10 ** (b["snr"] / 10) / 2))
            allowed = int(2 * ser * len(residual) + 5) if b["snr"] < 20 else 0
            if b["fmt"]:
                # square 16QAM, both dimensions
                ser = 1.5 * erfc(sqrt(10 ** (b["snr"] / 10) / 10))
                allowed = int(2 * ser * len(residual) + 3)
            tally(group, len(symbol_errors) <= allowed, "hard decisions",
                  stim + " snr %.0f" % b["snr"], "<= %d" % allowed,
                  "%d errors, first %s" % (len(symbol_errors), symbol_errors[:2]))
            slips = sum(evt[t][3] for t in range(b["start"] + LAT_CARRIER,
                                                 b["start"] + b["total"] + LAT_CARRIER)
                        if t in evt)
            tally(group, slips == 0, "no slip pulse", stim, 0, slips)
        if ok_hw and residual and b["kind"] not in SLIP_KINDS + ("reorder",) and \
                b["snr"] >= 20:
            check_continuity(tally, group, stim, p, residual)
        if ok_hw and residual and b["kind"] in SLIP_KINDS:
            check_continuity(tally, group, stim, p, residual, steps_only=True)
        if ok_hw and residual and b["fmt"]:
            check_search(tally, group, stim, p, b, residual, q0, order, ref["early"], t_nco)

        # quadrant, noise and scale
        ev31 = evt.get(b["start"] + 31 + LAT_CARRIER)
        if ev31 is not None and b["kind"] not in ("no_preamble", "corrupt") + DEGENERATE_KINDS:
            tally(group, ev31[4] == 1, "car_noise_valid with window cycle 31", stim, 1, ev31[4])
            noise_hw = ev31[5]
            if ok_hw:
                est = noise_reference(p, b, q0, order, ref["early"], t_nco)
                tol = 0.05 * est * 4096 + 3
                tally(group, abs(noise_hw - est * 4096) <= tol, "car_noise against the rule",
                      stim, "%.1f" % (est * 4096), noise_hw)
                true = 10 ** (-b["snr"] / 10)
                spread = 4 * np.sqrt(1 / (1.5 * estimate_cycles(t_nco) * p))
                tally(group, abs(noise_hw / 4096 - true) <= spread * true + 2 / 4096,
                      "car_noise against the channel", stim, "%.1f" % (true * 4096), noise_hw)
            if cfg["llr_scale_man"]:
                exp_scale = {cfg["llr_scale_man"]}
            elif noise_hw == 0:
                exp_scale = {0xFFFF}
            else:
                val = 2 * np.sqrt(2) / (noise_hw / 4096) * 256
                exp_scale = {min(int(np.floor(val)), 0xFFFF), min(int(np.ceil(val)), 0xFFFF)}
            good = len(scale_vals) == 1 and all(
                min(abs(s - e) for e in exp_scale) <= max(2, 2 ** -10 * max(exp_scale))
                for s in scale_vals)
            tally(group, good, "llr_scale", stim, sorted(exp_scale), sorted(scale_vals))

        # lock
        lock_end = evt.get(b["start"] + min(last_live, b["win"] - 1) + LAT_CARRIER)
        lock_start = evt.get(b["start"] + 1 + LAT_CARRIER)
        if lock_start is not None:
            tally(group, lock_start[6] == 0, "lock cleared after window cycle 0", stim, 0,
                  lock_start[6])
        if lock_end is not None and b["kind"] in ("sync", "phase", "man_scale", "noise", "skew",
                                                  "qam", "qam_phase", "qam_window",
                                                  "qam_skew"):
            tally(group, lock_end[6] == 1, "car_locked at burst end", stim, 1, lock_end[6])
        if lock_end is not None and b["kind"] in FAIL_KINDS:
            tally(group, lock_end[6] == 0, "not locked after sync failure", stim, 0, lock_end[6])

        # delayed polarization, counted in output polarizations (0 none, 1 X, 2 Y)
        if lock_end is not None and ok_hw:
            want = 0
            if b["early"] is not None:
                want = 1 + (b["early"] if order == 0 else 1 - b["early"])
            tally(group, len(lock_end) > 7 and lock_end[7] == want, "car_skew", stim, want,
                  lock_end[7] if len(lock_end) > 7 else "not logged")

        # decision-directed errors
        if b["kind"] != "reorder":
            check_err(tally, group, stim, p, ng, b, err, out, ok_hw, q0, order,
                      ref["early"] if ok_hw else None)
        q_early = q0 - int(ok_hw and ref["early"] is not None)
        own = [q0 - int(ok_hw and ref["early"] == src) for src in range(2)]
        check_ffb(tally, group, stim, p, b, ffb, ok_hw, q_early, t_nco, own)

    for g in sorted(tally.groups):
        print("GROUP %-14s %5d passed %3d failed" % (g, *tally.groups[g]))
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    return tally.failed == 0


def decode_out(p, v):
    # valid, sb, first, last, zero, scale, then the masks and the 4 P values
    mask = v[6:6 + p]
    pil = v[6 + p:6 + 2 * p]
    vals = np.array(v[6 + 2 * p:6 + 6 * p]).reshape(4, p)
    x = vals[0] + 1j * vals[1]
    y = vals[2] + 1j * vals[3]
    return dict(valid=v[0], first=v[2], last=v[3], zero=v[4], scale=v[5],
                sym_valid=np.array(mask), pilot=np.array(pil), sym=(x, y))


def wrap(v):
    return (v + 0.5) % 1.0 - 0.5


def check_continuity(tally, group, stim, p, residual, steps_only=False):
    """The derotation applied to each symbol is angle(u / z), known exactly."""
    blocks = defaultdict(lambda: [[], []])
    worst_abs = 0.0
    worst_at = None
    for pos, pol, u, z, theta in residual:
        if abs(z) < 200 or abs(u) < 200:
            continue
        rot = np.angle(u / z) / (2 * np.pi)
        blocks[pos // 4][pol].append((rot, theta))
        if abs(wrap(theta + rot)) > worst_abs:
            worst_abs = abs(wrap(theta + rot))
            worst_at = (pos // p, pos % p, pol)
    if not steps_only:
        tally(group, worst_abs <= 1 / 32, "applied phase against the channel phase", stim,
              "<= 1/32 turn", "%.4f turn at window cycle, lane, output %s" % (worst_abs,
                                                                             worst_at))
    spread = 0.0
    phase = {}
    for blk, per_pol in blocks.items():
        for pol in range(2):
            vals = per_pol[pol]
            if not vals:
                continue
            ref = vals[0][0]
            spread = max(spread, max(abs(wrap(v[0] - ref)) for v in vals))
            phase[(blk, pol)] = (ref, vals[0][1])
    tally(group, spread <= 0.004, "one phase per sub-block of four lanes", stim,
          "<= 0.004 turn", "%.4f turn" % spread)
    edge = 0.0
    inner = 0.0
    worst_step = 0.0
    for (blk, pol), (rot, theta) in phase.items():
        prev = phase.get((blk - 1, pol))
        if prev is None:
            continue
        step = abs(wrap((rot - prev[0]) + (theta - prev[1])))
        worst_step = max(worst_step, abs(wrap(rot - prev[0])))
        if (blk * 4) % p == 0:
            edge = max(edge, step)
        else:
            inner = max(inner, step)
    if not steps_only:
        tally(group, max(edge, inner) <= 1 / 32, "phase step against the channel step", stim,
              "<= 1/32 turn", "cycle edges %.4f, inside %.4f turn" % (edge, inner))


def noise_reference(p, b, q0, order, early, t_nco):
    pre_len = PRE_CYCLES * p
    pre = [lfsr_symbols(SEEDS["PRE_X"], pre_len), lfsr_symbols(SEEDS["PRE_Y"], pre_len)]
    total = 0.0
    cycles = estimate_cycles(t_nco)
    for out in range(2):
        s = out if order == 0 else 1 - out
        for blk in range(t_nco * p // 4, (t_nco + cycles) * p // 4):
            acc = 0.0
            corr = 0j
            for k in range(4):
                j = blk * 4 + k
                i = j - q0 + int(early == out)
                z = b["z"][out, j] / SYM_ONE
                ref = pre[s][i] * np.sqrt(2) if 0 <= i < pre_len else 0
                acc += abs(z) ** 2
                corr += z * np.conj(ref)
            total += acc - abs(corr) ** 2 / 8
    return total / (1.5 * cycles * p)


def check_err(tally, group, stim, p, ng, b, err, out, ok_hw, q0, order, early):
    lanes = [g * (p // ng) for g in range(ng)]
    L = b["L"]
    bad_timing = []
    worst = 0.0
    where = None
    checked = 0
    classes = defaultdict(int)
    nco_step = int(round(b["rot_freq"] / 64))
    for n in range(b["total"]):
        t = b["start"] + n + LAT_ERR
        v = err.get(t)
        q_early = q0 - int(early is not None)
        expect = ok_hw and (b["trunc"] is None or n < b["trunc"]) and n >= 32 and \
            n * p + (ng - 1) * p // ng < q_early + L * p and n <= L + (b["c"] + 17) // p
        seen = v is not None and v[0] == 1
        if seen != expect:
            bad_timing.append(n)
            continue
        if not seen:
            continue
        if v[1] != b["epoch"] or v[2] != n:
            bad_timing.append(n)
            continue
        beat = out.get(b["start"] + n + LAT_CARRIER)
        if beat is None:
            continue
        sym = decode_out(p, beat)["sym"]
        vals = np.array(v[3:3 + 4 * ng]).reshape(4, ng)
        for pol in range(2):
            q = pol if order == 0 else 1 - pol
            for g, lane in enumerate(lanes):
                j = n * p + lane
                # the error of a delayed output refers to the lane that produced it
                k_out = j + int(early == pol)
                if k_out // p == n:
                    u = sym[q][k_out % p]
                else:
                    nxt = out.get(b["start"] + k_out // p + LAT_CARRIER)
                    if nxt is None:
                        continue
                    u = decode_out(p, nxt)["sym"][q][k_out % p]
                z = b["z"][pol, j]
                if abs(u) < 64 or abs(z) < 64:
                    continue
                nsym = k_out - q0 - PRE_CYCLES * p
                data16 = b["fmt"] and 0 <= nsym < (L - PRE_CYCLES) * p and nsym % 64 != 0
                if data16 and near_boundary(u):
                    continue
                d = decide(u, data16)
                if b["fmt"]:
                    classes["data" if data16 else "pilot" if nsym >= 0 and nsym % 64 == 0
                            else "preamble"] += 1
                back = (z / u) / abs(z / u)
                psi = (b["rot_phase"][n] + lane * nco_step) / 65536
                expect_e = (d - u) * back * np.exp(2j * np.pi * psi)
                seen_e = complex(vals[2 * pol][g], vals[2 * pol + 1][g])
                miss = abs(seen_e - expect_e) - 0.02 * abs(d - u)
                if miss > worst:
                    worst = miss
                    where = (n, lane, pol, expect_e, seen_e)
                checked += 1
    tally(group, not bad_timing, "err valid, epoch and cycle", stim,
          "n >= 32 inside the burst, %d cycles after in" % LAT_ERR,
          "bad cycles %s" % bad_timing[:6])
    if checked:
        tally(group, worst <= 4, "err values in the equalizer domain", stim,
              "within 4 LSB + 2%", "worst excess %.1f at %s" % (worst, where))
    if b["fmt"] and ok_hw:
        # pilots meet the gradient lanes only when q0 is a multiple of P / NG
        want = {"data", "preamble"} | ({"pilot"} if (q0 - int(early is not None)) %
                                       (p // ng) == 0 else set())
        tally(group, want <= set(classes), "16QAM errors on data, QPSK on pilots and preamble",
              stim, sorted(want), dict(classes))


def check_ffb(tally, group, stim, p, b, ffb, ok_hw, q0, t_nco, own):
    L = b["L"]
    bad = []
    vals = []
    for n in range(b["total"]):
        t = b["start"] + n + LAT_FFB
        v = ffb.get(t)
        expect = ok_hw and (b["trunc"] is None or n < b["trunc"]) and n > t_nco and \
            (n + 1) * p <= q0 + L * p
        seen = v is not None and v[0] == 1
        if seen != expect:
            bad.append(n)
            continue
        if seen:
            if v[1] != b["epoch"]:
                bad.append(n)
            vals.append(v[2])
    tally(group, not bad, "ffb valid and epoch", stim, "n > T up to the burst end",
          "bad cycles %s" % bad[:6])
    if vals and b["kind"] in ("phase", "qam_phase"):
        cyc = [n for n in range(b["total"]) if ffb.get(b["start"] + n + LAT_FFB) is not None]
        adv = []
        for n in cyc:
            lo, hi = n * p, n * p + p - 1
            adv.append(np.mean([(b["theta"][o, hi] - b["theta"][o, lo]) * p / (p - 1)
                                for o in range(2)]))
        exp = np.mean(adv) / p * 2 ** 22 / 2 ** b["cfg"]["freq_fb_shift"]
        mean = float(np.mean(vals))
        tol = 0.1 * abs(exp) + 3
        if b["fmt"]:
            # the ramp leaves a small mean, so the phase error of up to 1/32 turn at
            # each end of the run is added
            tol += 2 ** 22 / 16 / 2 ** b["cfg"]["freq_fb_shift"] / (len(cyc) * p)
        tally(group, abs(mean - exp) <= tol, "ffb mean residual frequency",
              stim, "%.1f +/- %.1f" % (exp, tol), "%.1f" % mean)

    # every step of a cycle from window cycle 33 on comes from the search, so the
    # advance is a whole number of 1/64 turns and needs no rounding
    if vals and b["fmt"]:
        theta = [search_phases(p, b, src, own[src], b["cfg"]["bps_half"], t_nco)[0] * 1024
                 for src in range(2)]
        wrong = []
        checked = 0
        for n in range(PRE_CYCLES + 1, b["total"]):
            v = ffb.get(b["start"] + n + LAT_FFB)
            if v is None:
                continue
            adv = 0
            for src in range(2):
                for blk in range(n * p // 4, (n + 1) * p // 4):
                    adv += (int(theta[src][blk] - theta[src][blk - 1]) + 8192) % 16384 - 8192
            want = (adv // 2 * 64 // p) >> b["cfg"]["freq_fb_shift"]
            checked += 1
            if v[2] != want:
                wrong.append((n, want, v[2]))
        tally(group, checked > 0 and not wrong, "ffb from the search steps", stim,
              "exact from window cycle 33 (%d cycles)" % checked,
              "%d differ, first (cycle, expected, seen) %s" % (len(wrong), wrong[:3]))


if __name__ == "__main__":
    if sys.argv[1] == "gen":
        generate(int(sys.argv[2]), sys.argv[3], sys.argv[4])
    else:
        sys.exit(0 if check(int(sys.argv[2]), sys.argv[3]) else 1)
