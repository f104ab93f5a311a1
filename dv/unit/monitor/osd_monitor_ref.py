#!/usr/bin/env python3
# =============================================================================
# osd_monitor_ref.py : monitor EVM and SNR stimulus and checker
# =============================================================================
"""Usage: osd_monitor_ref.py gen P SEED OUTDIR | check P OUTDIR"""

import math
import sys

import numpy as np

SYM_ONE = 512
SYM_MIN = -2048
SYM_MAX = 2047
QPSK_LEVEL = 362
QAM_INNER = 162
QAM_OUTER = 486
QAM_EDGE = 324
ERR_ONE = 1 << 18
EVM_LANES = 8
PRE_CYCLES = 32
LEN_MAX = 4095
PILOT_PERIOD = 64
SLOTS = 16
SYNC_CYCLE = 28
NHEAD = 23
ST_OK = 0
ST_TRUNCATED = 3
ST_SYNC_FAIL = 6

# largest decision error per dimension that a 12-bit symbol can carry
ERR_MAX = {"qpsk": 1685, "qam": 1561}

# symbol = level + error, for the error range that keeps the symbol in the
# level's decision region
BRANCHES = {
    "qpsk": ((QPSK_LEVEL, -362, 1685), (-QPSK_LEVEL, -1686, 361)),
    "qam": ((QAM_OUTER, -162, 1561), (QAM_INNER, -162, 161), (-QAM_INNER, -161, 161),
            (-QAM_OUTER, -1562, 162)),
}

HOV_LEAD = 20
GAP = 110
TAIL = 200


# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
def case_list():
    cases = []

    def add(label, fmt, length, evm=None, total=None, offset=0, zero_at=None, cause=None,
            stall=0):
        cases.append(dict(label=label, fmt=fmt, length=length, evm=evm, total=total,
                          offset=offset, zero_at=zero_at, cause=cause, stall=stall))

    # ordinary bursts, noise of a set EVM and sums of an exact EVM
    add("qpsk_noise05", 0, 64, evm=0.05)
    add("qpsk_noise20", 0, 96, evm=0.20, offset=1)
    add("qpsk_noise50", 0, 64, evm=0.50)
    add("qam_noise05", 1, 80, evm=0.05)
    add("qam_noise15", 1, 64, evm=0.15, offset=1, stall=60)
    add("qam_noise30", 1, 128, evm=0.30)
    add("qam_noise50", 1, 64, evm=0.50)
    n = 2 * EVM_LANES * (72 - PRE_CYCLES)
    for fmt, percent in ((0, 10), (1, 25), (0, 50), (1, 50)):
        add("%s_exact%02d" % (("qpsk", "qam")[fmt], percent), fmt, 72,
            total=n * ERR_ONE * percent ** 2 // 10000)
    add("qpsk_truncated", 0, 96, evm=0.10, zero_at=60, cause="trunc")
    add("qam_sync_fail", 1, 64, evm=0.10, zero_at=SYNC_CYCLE, cause="sync")
    add("qpsk_error_free", 0, 48, total=0)
    add("qam_error_free", 1, 48, total=0)

    # Sums from n 2^18 to n 2^18 + 2^18 - 1 leave exactly n in the top word of
    # the divider's dividend, the edge of its range check, so they are placed
    # on both sides of that band.
    steps = (("far_below", -ERR_ONE), ("below", -1), ("exact", 0), ("above", 1),
             ("mid", ERR_ONE // 2), ("top", ERR_ONE - 1), ("next", ERR_ONE))
    for fmt, length in ((0, 48), (1, 48), (0, 300), (1, 1000)):
        n = 2 * EVM_LANES * (length - PRE_CYCLES)
        for name, delta in steps:
            add("%s_n%d_%s" % (("qpsk", "qam")[fmt], n, name), fmt, length,
                total=n * ERR_ONE + delta, offset=length % 2)

    # largest count of a legal burst
    n = 2 * EVM_LANES * (LEN_MAX - PRE_CYCLES)
    for name, delta in (("exact", 0), ("top", ERR_ONE - 1)):
        add("qpsk_n%d_%s" % (n, name), 0, LEN_MAX, total=n * ERR_ONE + delta)
    return cases


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
def decision(y, qam):
    sign = 1 if y >= 0 else -1
    if not qam:
        return sign * QPSK_LEVEL
    return sign * (QAM_OUTER if abs(y) >= QAM_EDGE else QAM_INNER)


def symbol_for_error(error, kind, draw):
    if draw[0] < 0.5:
        error = -error
    choices = [level + error for level, low, high in BRANCHES[kind] if low <= error <= high]
    return choices[int(draw[1] * len(choices))]


def noisy_symbols(count, kind, evm, rng):
    if kind == "qam":
        points = np.array([-3, -1, 1, 3]) / math.sqrt(10)
    else:
        points = np.array([-1, 1]) / math.sqrt(2)
    ideal = points[rng.integers(len(points), size=count)]
    noisy = (ideal + rng.normal(scale=evm / math.sqrt(2), size=count)) * SYM_ONE
    return np.clip(np.rint(noisy), SYM_MIN, SYM_MAX).astype(int)


def squares_for(residual, count, limit):
    """Exactly count squares of at most limit^2 that add up to residual."""
    if count == 0:
        return [] if residual == 0 else None
    top = min(limit, math.isqrt(residual))
    for a in range(top, max(-1, top - 40), -1):
        rest = residual - a * a
        if rest > (count - 1) * limit * limit:
            break
        found = squares_for(rest, count - 1, limit)
        if found is not None:
            return [a] + found
    return None


def errors_for_total(total, kinds, rng):
    """Decision errors, one per measured dimension, whose squares add up to total."""
    spare = 6
    limit = min(ERR_MAX[k] for k in kinds)
    body = len(kinds) - spare
    target = max(0, total - spare * (limit // 2) ** 2)
    shape = rng.normal(size=body)

    def body_errors(scale):
        return np.clip(np.rint(scale * shape), -limit, limit).astype(np.int64)

    low, high = 0.0, float(limit)
    for _ in range(60):
        middle = (low + high) / 2
        if int(np.sum(body_errors(middle) ** 2)) <= target:
            low = middle
        else:
            high = middle
    errors = [int(e) for e in body_errors(low)]
    tail = squares_for(total - sum(e * e for e in errors), spare, limit)
    if tail is None:
        raise ValueError("no decomposition of %d" % total)
    errors += tail
    order = rng.permutation(len(errors))
    return [errors[i] for i in order]


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def generate(p, seed, outdir):
    rng = np.random.default_rng(seed)
    stride = p // EVM_LANES
    rows = []

    def idle(ready=1, hov=None):
        head = [1] + [0] * (NHEAD - 1)
        head[19] = ready
        if hov is not None:
            head[13:19] = [1] + hov
        lanes = rng.integers(-700, 700, size=4 * p)
        rows.append((head, 0, 0, lanes))

    with open(outdir + "/cases.txt", "w") as out:
        for index, c in enumerate(case_list()):
            length, fmt, q0 = c["length"], c["fmt"], c["offset"]
            win = length + 1 + (-(-34 // p))
            slot, tag, onu = index % SLOTS, index & 0xFF, (37 * index + 5) & 0xFF
            payload = (length - PRE_CYCLES) * p

            for k in range(GAP - HOV_LEAD):
                idle()
            idle(hov=[length, fmt, slot, tag, onu])
            for k in range(HOV_LEAD - 1):
                idle()

            # payload map of the window
            index_of = np.arange(win * p).reshape(win, p) - q0 - PRE_CYCLES * p
            valid = (index_of >= 0) & (index_of < payload)
            pilot = valid & (index_of % PILOT_PERIOD == 0)
            zeroed = np.zeros(win, dtype=bool)
            if c["zero_at"] is not None:
                zeroed[c["zero_at"]:] = True
            kind = np.where(valid & ~pilot & (fmt == 1), "qam", "qpsk")

            # every lane of the window, then the measured dimensions of a set sum
            spread = 0.1 if c["evm"] is None else c["evm"]
            symbols = np.empty((4, win, p), dtype=int)
            for part in range(4):
                qpsk = noisy_symbols(win * p, "qpsk", spread, rng).reshape(win, p)
                qam = noisy_symbols(win * p, "qam", spread, rng).reshape(win, p)
                symbols[part] = np.where(kind == "qam", qam, qpsk)
            if c["total"] is not None:
                spots = [(part, w, k) for w in range(win) for k in range(0, p, stride)
                         if valid[w, k] and not zeroed[w] for part in range(4)]
                errors = errors_for_total(c["total"], [kind[w, k] for _, w, k in spots], rng)
                draws = rng.random((len(spots), 2))
                for (part, w, k), error, draw in zip(spots, errors, draws):
                    symbols[part, w, k] = symbol_for_error(error, str(kind[w, k]), draw)

            for w in range(win):
                head = [1, 1, int(w == 0), int(w == win - 1), w, length, fmt, slot, tag, onu,
                        int(zeroed[w]), int(np.any(index_of[w] == 0)),
                        int(np.any(index_of[w] == payload - 1)), 0, 0, 0, 0, 0, 0, 1,
                        int(w == SYNC_CYCLE), int(c["cause"] != "sync"),
                        int(zeroed[w] and c["cause"] == "trunc")]
                mask_valid = sum(1 << k for k in range(p) if valid[w, k])
                mask_pilot = sum(1 << k for k in range(p) if pilot[w, k])
                rows.append((head, mask_valid, mask_pilot, symbols[:, w, :].reshape(-1)))

            for k in range(c["stall"]):
                idle(ready=0)
            out.write("%s %d %d\n" % (c["label"], fmt, -1 if c["total"] is None else c["total"]))

    for k in range(TAIL):
        idle()
    with open(outdir + "/stim.txt", "w") as out:
        for head, mask_valid, mask_pilot, lanes in rows:
            out.write("%s %x %x %s\n" % (" ".join(str(v) for v in head), mask_valid, mask_pilot,
                                         " ".join(str(int(v)) for v in lanes)))


# -----------------------------------------------------------------------------
# Expected report fields
# -----------------------------------------------------------------------------
def evm_squared(total, count):
    """EVM squared in U0.32, saturated at EVM 1.0."""
    if total >= count * ERR_ONE:
        return (1 << 32) - 1
    return (total << 14) // count


def log2_q8(q):
    exponent = q.bit_length() - 1
    mant = (q << (31 - exponent)) >> 16
    frac = 0
    for _ in range(8):
        square = mant * mant
        frac <<= 1
        if square >> 31:
            frac |= 1
            mant = square >> 16
        else:
            mant = (square >> 15) & 0xFFFF
    return exponent * 256 + frac


def expected_fields(total, count):
    if count == 0:
        return 0xFFFF, 0
    q = evm_squared(total, count)
    evm = math.isqrt(q)
    if q == 0:
        return evm, 0x7FFF
    snr = min((8192 - log2_q8(q)) * 771 // 256, 0x7FFF)
    return evm, snr


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def signed16(v):
    return v - 0x10000 if v & 0x8000 else v


def windows_of(p, path):
    """Measured count and squared error sum of every window, from the stimulus."""
    stride = p // EVM_LANES
    found = []
    current = None
    for line in open(path):
        f = line.split()
        head = [int(v) for v in f[:NHEAD]]
        mask_valid = int(f[NHEAD], 16)
        mask_pilot = int(f[NHEAD + 1], 16)
        lanes = [int(v) for v in f[NHEAD + 2:]]
        valid, active, first, last = head[0:4]
        if not (valid and active):
            continue
        if first:
            current = dict(fmt=head[6], slot=head[7], tag=head[8], onu=head[9], count=0, total=0,
                           sync_ok=None, trunc=False)
        if head[20]:
            current["sync_ok"] = head[21] == 1
        current["trunc"] |= head[22] == 1
        if not head[10]:
            for k in range(0, p, stride):
                if not mask_valid >> k & 1:
                    continue
                qam = head[6] == 1 and not mask_pilot >> k & 1
                current["count"] += 2
                for part in range(4):
                    y = lanes[part * p + k]
                    current["total"] += (y - decision(y, qam)) ** 2
        if last:
            found.append(current)
    return found


def check(p, outdir):
    cases = [line.split() for line in open(outdir + "/cases.txt")]
    windows = windows_of(p, outdir + "/stim.txt")
    reports = []
    end = None
    for line in open(outdir + "/monitor.log"):
        f = line.split()
        if f and f[0] == "rpt":
            reports.append([int(v) for v in f[1:]])
        elif f and f[0] == "end":
            end = int(f[1])
    failed = 0
    passed = 0

    def verdict(ok, label, what, expected, seen):
        nonlocal failed, passed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL %s: %s | expected %s | seen %s" % (label, what, expected, seen))

    if end is None:
        verdict(False, "log", "end marker", "present", "missing")
    verdict(len(windows) == len(cases), "stimulus", "windows", len(cases), len(windows))
    verdict(len(reports) == len(cases), "reports", "monitor fills", len(cases), len(reports))

    print("%-24s %6s %12s %9s %6s %6s %6s %6s" % ("case", "n", "sum", "EVM %", "evm", "seen",
                                                  "snr", "seen"))
    for index, (case, window) in enumerate(zip(cases, windows)):
        label, fmt, total = case[0], int(case[1]), int(case[2])
        count, measured = window["count"], window["total"]
        if total >= 0:
            verdict(measured == total, label, "squared error sum of the stimulus", total, measured)
        evm, snr = expected_fields(measured, count)
        if 0 < count and 0 < evm < 0xFFFF:
            exact = math.sqrt(measured / count) / SYM_ONE
            verdict(abs(evm / 65536.0 - exact) < 2.0 / 65536, label, "checker EVM",
                    "%.6f" % exact, evm)
            exact_db = -20 * math.log10(exact)
            verdict(abs(snr / 256.0 - exact_db) < 0.05, label, "checker SNR",
                    "%.3f dB" % exact_db, snr)
        if index >= len(reports):
            continue
        _, slot, tag, onu, rfmt, seen_status, seen_evm, seen_snr, seen_q = reports[index]
        verdict((slot, tag, onu, rfmt) == (window["slot"], window["tag"], window["onu"], fmt),
                label, "slot, tag, ONU and format",
                (window["slot"], window["tag"], window["onu"], fmt), (slot, tag, onu, rfmt))
        if not window["sync_ok"]:
            status = ST_SYNC_FAIL
        elif window["trunc"]:
            status = ST_TRUNCATED
        else:
            status = ST_OK
        verdict(seen_status == status, label, "status", status, seen_status)
        verdict(seen_evm == evm, label, "evm (n %d, sum %d)" % (count, measured),
                "0x%04X" % evm, "0x%04X" % seen_evm)
        verdict(signed16(seen_snr) == snr, label, "snr (n %d, sum %d)" % (count, measured),
                snr, signed16(seen_snr))
        if count:
            q = evm_squared(measured, count)
            verdict(seen_q == q, label, "divider q (n %d, sum %d)" % (count, measured),
                    "0x%08X" % q, "0x%08X" % seen_q)
        percent = 100 * math.sqrt(measured / count) / SYM_ONE if count else float("nan")
        print("%-24s %6d %12d %9.4f %6X %6X %6d %6d" % (label, count, measured, percent, evm,
                                                        seen_evm, snr, signed16(seen_snr)))

    print("osd_monitor P=%d: %d passed, %d failed" % (p, passed, failed))
    return failed == 0


if __name__ == "__main__":
    if sys.argv[1] == "gen":
        generate(int(sys.argv[2]), int(sys.argv[3]), sys.argv[4])
    else:
        sys.exit(0 if check(int(sys.argv[2]), sys.argv[3]) else 1)
