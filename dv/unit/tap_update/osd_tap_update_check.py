#!/usr/bin/env python3
# =============================================================================
# osd_tap_update_check.py : tap update log against its section's rules
# =============================================================================
"""Usage: osd_tap_update_check.py P LOG"""

import sys
from collections import defaultdict

import numpy as np

SEED_LAT = 4
GRAD_LAT = 11
RESEED_HOLDOFF = 64
T_PAYLOAD = 32
NTAPS = 9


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
                                   conf=int(f[7]), label=f[8], length=int(f[9])))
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
            log[f[0]].append([int(x) for x in f[1:]])
        elif f[0] == "tapdd":
            log["tapdd"].append((int(f[1]), int(f[2])))
        elif f[0] in ("hold", "reseed_alone", "reset"):
            log[f[0]].append(int(f[1]))
        elif f[0] == "estimate":
            log["estimate"].append([int(x) for x in f[1:]])
        elif f[0] == "end":
            end = int(f[1])
    return log, end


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


def main():
    p = int(sys.argv[1])
    log, end = parse(sys.argv[2])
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
        bursts.append(dict(h, cfg=cfgs[k], jones=log["jones"][k], until=nxt))

    def cfg_at(t):
        cur = None
        for c in cfgs:
            if c["cycle"] <= t:
                cur = c
        return cur

    # accepted sources by cycle, with their epoch
    sources = defaultdict(list)
    for t, epoch, wcycle, trunc in log["eq"]:
        sources[t].append(("cma", epoch, wcycle, trunc))
    for t, epoch, wcycle in log["err"]:
        sources[t].append(("dd", epoch, wcycle, 0))

    # ---- epoch and seed loads ------------------------------------------------
    epoch = 0
    seed_cycles = {h["cycle"] + SEED_LAT for h in hovs}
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
            after = [h["cycle"] for h in hovs if h["cycle"] > r]
            first = after[0] + SEED_LAT if after else None
            tally("reset", t == first and ld["epoch"] == 1,
                  "first load after reset is the next seed with epoch 1",
                  "reset at %d, errors of epoch 0 after it" % r,
                  "cycle %s epoch 1" % first, "cycle %d epoch %d" % (t, ld["epoch"]))
        is_seed = prev is None or ld["epoch"] != prev["epoch"]
        if is_seed:
            tally("epoch", ld["epoch"] == (epoch + 1) % 16, "epoch advances by one at a seed",
                  "load at %d" % t, (epoch + 1) % 16, ld["epoch"])
            tally("epoch", t in seed_cycles or ld["reseed"] == 1,
                  "new epoch only at handover + 4 or a re-seed", "load at %d" % t,
                  "seed or re-seed", "neither")
            epoch = ld["epoch"]
            seed_loads.append(ld)
        else:
            # a gradient write traced back to an accepted source of this epoch
            cfg = cfg_at(t - GRAD_LAT)
            ok = False
            for kind, e, wcycle, trunc in sources.get(t - GRAD_LAT, []):
                if e != ld["epoch"]:
                    continue
                if kind == "dd" and cfg["dd"]:
                    ok = True
                if kind == "cma" and not trunc and (not cfg["dd"] or wcycle < T_PAYLOAD):
                    ok = True
            if not ok:
                grad_bad.append(t)
        prev = ld
    tally("epoch", not grad_bad, "every gradient write has an accepted source 11 cycles "
          "earlier with the current epoch", "all writes", "none without", "%d writes, first %s"
          % (len(grad_bad), grad_bad[:5]))

    for b in bursts:
        group = b["label"]
        stim = "%s handover at %d" % (b["label"], b["cycle"])
        ld = load_at.get(b["cycle"] + SEED_LAT)
        if ld is None:
            tally(group, False, "seed load at handover + 4", stim, "load", "none")
            continue
        re, im = seed_taps(b["a"], b["b"], b["conf"], b["cfg"]["precomp"])
        diff = int(max(np.max(np.abs(re - ld["re"])), np.max(np.abs(im - ld["im"]))))
        tally(group, diff == 0, "seed taps floor(M precomp / 2^14)", stim, "exact",
              "largest difference %d" % diff)
        prior = [x for x in loads if x["cycle"] < ld["cycle"]]
        if prior:
            was_reset = any(prior[-1]["cycle"] <= r < ld["cycle"] for r in log["reset"])
            want = 1 if was_reset else (prior[-1]["epoch"] + 1) % 16
            tally(group, ld["epoch"] == want, "seed epoch", stim, want, ld["epoch"])

        # the seed holds until a source of the new epoch can reach the taps
        first_src = None
        for t in sorted(sources):
            if t < ld["cycle"] or t >= b["until"] + SEED_LAT:
                continue
            cfg = cfg_at(t)
            for kind, e, wcycle, trunc in sources[t]:
                if e == ld["epoch"] and ((kind == "dd" and cfg["dd"]) or
                                         (kind == "cma" and not trunc and
                                          (not cfg["dd"] or wcycle < T_PAYLOAD))):
                    first_src = t if first_src is None else min(first_src, t)
        early = [x["cycle"] for x in loads
                 if ld["cycle"] < x["cycle"] < (first_src or 10 ** 9) + GRAD_LAT]
        tally(group, not early, "no write before the first current source + 11 (stale "
              "errors dropped)", stim, "after %s" % ((first_src or 0) + GRAD_LAT),
              "writes at %s" % early[:4])

        in_burst = [x for x in loads if ld["cycle"] <= x["cycle"] < b["until"]]
        j = b["jones"]

        # decision-directed mode flag
        if b["cfg"]["dd"]:
            dd_writes = [x["cycle"] for x in in_burst
                         if x["epoch"] == ld["epoch"] and x["cycle"] != ld["cycle"] and
                         any(k == "dd" and e == x["epoch"]
                             for k, e, _, _ in sources.get(x["cycle"] - GRAD_LAT, []))]
            rises = [t for t, v in log["tapdd"] if v == 1 and ld["cycle"] <= t < b["until"]]
            if group in ("dd_switch", "track"):
                tally(group, bool(dd_writes) and bool(rises) and rises[0] == dd_writes[0],
                      "tap_dd rises with the first decision-directed write", stim,
                      dd_writes[:1], rises[:1])
            if group == "dd_silent":
                last_cma = max([t for t, e, w, tr in log["eq"]
                                if b["cycle"] < t < b["until"] and w < T_PAYLOAD] or [0])
                late = [x["cycle"] for x in in_burst if x["cycle"] > last_cma + GRAD_LAT]
                tally(group, not late, "no write after the preamble without errors", stim,
                      "none after %d" % (last_cma + GRAD_LAT), late[:4])
        falls = [t for t, v in log["tapdd"] if v == 0 and t == ld["cycle"]]
        was_dd = [t for t, v in log["tapdd"] if t < ld["cycle"]]
        if was_dd and log["tapdd"][[t for t, v in log["tapdd"]].index(was_dd[-1])][1] == 1:
            tally(group, bool(falls), "tap_dd cleared by the handover seed load", stim,
                  ld["cycle"], falls)

        # convergence on the main cursor
        def xt(x):
            return crosstalk_db(cursor(x) @ jones_at(j, x["cycle"]))

        if group in ("cma_seed", "cma_fast", "dd_switch", "cma_identity", "track"):
            first_db = xt(in_burst[0])[0]
            last = in_burst[-1]
            last_db = xt(last)[0]
            limit = {"cma_seed": -25, "cma_fast": -25, "dd_switch": -20, "cma_identity": -15,
                     "track": -17}[group]
            print("FIGURE %s crosstalk seed %.1f dB, end %.1f dB, energy %.2f" % (
                group, first_db, last_db, energy(last)))
            tally(group, last_db <= limit, "crosstalk at the burst end", stim,
                  "<= %d dB (seed %.1f dB)" % (limit, first_db), "%.1f dB" % last_db)
            tally(group, energy(last) < 4.0, "tap energy bounded", stim, "< 4",
                  "%.2f" % energy(last))
            if group in ("cma_seed", "cma_fast"):
                t5 = in_burst[0]["cycle"] + 9 + GRAD_LAT + 5 * 64
                near = [x for x in in_burst if x["cycle"] <= t5]
                db5 = xt(near[-1])[0]
                tally(group, db5 <= first_db - 15, "decay over five time constants", stim,
                      "<= %.1f dB" % (first_db - 15), "%.1f dB" % db5)
            if group == "cma_identity":
                tally(group, rho(last) >= 0.5, "separating solution (rho)", stim, ">= 0.5",
                      "%.3f" % rho(last))
            if group == "track":
                half = [x for x in in_burst if x["cycle"] > (in_burst[0]["cycle"] +
                                                             in_burst[-1]["cycle"]) / 2]
                worst = max(xt(x)[0] for x in half)
                print("FIGURE track worst crosstalk in the second half %.1f dB" % worst)
                tally(group, worst <= limit, "crosstalk while tracking 1 Mrad/s", stim,
                      "<= %d dB, lag 0.08 rad gives -21.9 dB" % limit, "%.1f dB" % worst)
            reseeds = [x for x in in_burst if x["reseed"]]
            tally(group, not reseeds, "no re-seed", stim, 0, len(reseeds))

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
                before = [y for y in in_burst if y["cycle"] < x["cycle"]][-1]
                g_before = cursor(before) @ jones_at(j, before["cycle"])
                g_after = cursor(x) @ jones_at(j, x["cycle"])
                straight = crosstalk_db(g_after)[1]
                tally(group, straight <= -15, "re-seed keeps the output order", stim,
                      "straight crosstalk <= -15 dB", "%.1f dB" % straight)
                turn = np.degrees(abs(np.angle(g_after[0, 0] * np.conj(g_before[0, 0]))))
                tally(group, turn <= 5.0, "re-seed keeps the phase of output X", stim,
                      "<= 5 deg", "%.2f deg" % turn)

    for g in sorted(tally.groups):
        print("GROUP %-14s %5d passed %3d failed" % (g, *tally.groups[g]))
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    sys.exit(1 if tally.failed else 0)


if __name__ == "__main__":
    main()
