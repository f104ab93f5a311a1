#!/usr/bin/env python3
# =============================================================================
# osd_ber_theory.py : BER theory and penalty at BER 1e-3
# =============================================================================
"""Bit error rate in AWGN and the penalty of a measured BER curve.

Usage:
  osd_ber_theory.py ber ESN0_DB [...] [qam16]          theory BER at each Es/N0
  osd_ber_theory.py esn0 [BER] [qam16]                 Es/N0 in dB at BER (1e-3)
  osd_ber_theory.py penalty FILE [LIMIT_DB] [qam16]    penalty of measured points

FILE holds one "esn0_db ber" pair per line. The penalty is the Es/N0 at
which the measured curve, interpolated in log BER, crosses 1e-3, minus the
theory value. The exit status is 1 when it exceeds LIMIT_DB (0.6 dB for
QPSK, 1.0 dB for 16QAM). The format is QPSK unless the last argument is
qam16.
"""

import sys

import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc

TARGET_BER = 1e-3
PENALTY_LIMIT_DB = {"qpsk": 0.6, "qam16": 1.0}


def qpsk_ber(esn0_db):
    """Gray-mapped QPSK, per bit, Es/N0 per polarization."""
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    return 0.5 * erfc(np.sqrt(esn0 / 2.0))


def qam16_ber(esn0_db):
    """Gray-mapped square 16QAM, per bit, exact (no nearest-neighbour cut)."""
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    u = np.sqrt(esn0 / 10.0)
    return 0.375 * erfc(u) + 0.25 * erfc(3.0 * u) - 0.125 * erfc(5.0 * u)


THEORY = {"qpsk": qpsk_ber, "qam16": qam16_ber}


def esn0_at_ber(ber=TARGET_BER, fmt="qpsk"):
    curve = THEORY[fmt]
    return brentq(lambda x: np.log10(curve(x)) - np.log10(ber), -10.0, 30.0)


def measured_esn0_at_ber(points, ber=TARGET_BER):
    """Es/N0 where the measured curve crosses ber, or None when it does not."""
    points = sorted((e, b) for e, b in points if b > 0.0)
    for (e0, b0), (e1, b1) in zip(points, points[1:]):
        l0, l1, lt = np.log10(b0), np.log10(b1), np.log10(ber)
        if (l0 - lt) * (l1 - lt) <= 0.0 and l0 != l1:
            return e0 + (lt - l0) * (e1 - e0) / (l1 - l0)
    return None


def penalty_db(points, ber=TARGET_BER, fmt="qpsk"):
    crossing = measured_esn0_at_ber(points, ber)
    if crossing is None:
        return None
    return crossing - esn0_at_ber(ber, fmt)


def main(argv):
    fmt = "qpsk"
    if len(argv) > 2 and argv[-1] in THEORY:
        fmt = argv[-1]
        argv = argv[:-1]
    if len(argv) < 2:
        print(__doc__)
        return 2
    mode = argv[1]
    if mode == "ber":
        for value in argv[2:]:
            print(f"{float(value):.3f} {THEORY[fmt](float(value)):.6e}")
        return 0
    if mode == "esn0":
        ber = float(argv[2]) if len(argv) > 2 else TARGET_BER
        print(f"{esn0_at_ber(ber, fmt):.4f}")
        return 0
    if mode == "penalty":
        limit = float(argv[3]) if len(argv) > 3 else PENALTY_LIMIT_DB[fmt]
        points = [tuple(map(float, line.split()[:2]))
                  for line in open(argv[2]) if line.strip() and not line.startswith("#")]
        result = penalty_db(points, fmt=fmt)
        if result is None:
            print("FAIL: measured points do not bracket BER 1e-3")
            return 1
        verdict = "PASS" if result <= limit else "FAIL"
        print(f"{verdict}: {fmt} penalty {result:.3f} dB at BER 1e-3 (theory {esn0_at_ber(fmt=fmt):.3f} dB, "
              f"limit {limit:.1f} dB)")
        return 0 if result <= limit else 1
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
