#!/usr/bin/env python3
# =============================================================================
# osd_stokes_cases.py : moment sets for the Stokes solver testbench
# =============================================================================
"""Writes the job list that osd_stokes_solver_tb drives into the solver.

Each line is one command. A job line reads
  job GROUP DELAY KIND CTX CONF_MIN POWER_MIN MEAN0 .. MEAN3 C11 C22 C33 C12 C13 C23
with DELAY the cycles since the previous command. A reset line reads
  reset DELAY CYCLES
Run with the output path as its only argument.
"""

import sys

import numpy as np

SEED = 20261220
II = 49                 # initiation interval of the specification
SAMPLES = 15 * 128      # samples of a window at P = 64
CONF_MIN = 0xC800       # reset values of the thresholds
POWER_MIN = 0x6000
COV_MAX = 2**31 - 1

rng = np.random.default_rng(SEED)
lines = []


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def unit(v):
    v = np.asarray(v, dtype=float)
    return v / np.linalg.norm(v)


def random_unit():
    return unit(rng.normal(size=3))


def basis_with(n):
    """Orthonormal basis whose first column is n."""
    n = unit(n)
    helper = np.array([1.0, 0.0, 0.0]) if abs(n[0]) < 0.9 else np.array([0.0, 1.0, 0.0])
    u = unit(np.cross(n, helper))
    w = np.cross(n, u)
    turn = rng.uniform(0, 2 * np.pi)
    u, w = np.cos(turn) * u + np.sin(turn) * w, -np.sin(turn) * u + np.cos(turn) * w
    return np.column_stack([n, u, w])


def emit(group, kind, ctx, mean, cov, delay=II, conf_min=CONF_MIN, power_min=POWER_MIN):
    """cov is a 3x3 float matrix in Stokes units, mean a 4-vector."""
    c = np.rint(cov).astype(np.int64)
    c = np.clip(c, -(2**31), COV_MAX)
    m = np.rint(mean).astype(np.int64)
    m[0] = int(np.clip(m[0], 0, 65535))
    m[1:] = np.clip(m[1:], -32768, 32767)
    fields = [c[0, 0], c[1, 1], c[2, 2], c[0, 1], c[0, 2], c[1, 2]]
    lines.append(
        "job %s %d %d %d %d %d %s %s" % (
            group, delay, kind, ctx, conf_min, power_min,
            " ".join(str(int(v)) for v in m),
            " ".join(str(int(v)) for v in fields)))


def direct_cov(normal, lam_min, lam_mid, lam_max):
    v = basis_with(normal)
    return v @ np.diag([lam_min, lam_mid, lam_max]) @ v.T


def scaled(lam_top, ratio_low, ratio_mid):
    """Eigenvalues with the largest at lam_top, mid = ratio_mid * top, min = ratio_low * mid."""
    lam_mid = lam_top * ratio_mid
    return ratio_low * lam_mid, lam_mid, lam_top


def mean_for(lam_mid, r=0.0, direction=None):
    """mean0 for a lens of this middle eigenvalue, with an offset of r * mean0."""
    mean0 = min(np.sqrt(2.0 * lam_mid), 65535.0)
    if direction is None:
        direction = random_unit()
    off = r * mean0 * unit(direction)
    return np.array([mean0, off[0], off[1], off[2]])


def su2():
    q = unit(rng.normal(size=4))
    a = complex(q[0], q[1])
    b = complex(q[2], q[3])
    return np.array([[a, b], [-np.conj(b), np.conj(a)]])


def cloud(jones, pdl_db=0.0, esn0_db=30.0, mode="lens", n=SAMPLES):
    """Stokes mean and covariance of received QPSK through a channel."""
    bits = rng.integers(0, 2, size=(4, n))
    x = ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / np.sqrt(2)
    y = ((1 - 2 * bits[2]) + 1j * (1 - 2 * bits[3])) / np.sqrt(2)
    if mode == "line":
        x = (1 - 2 * bits[0]) * (1 + 1j) / np.sqrt(2)
        y = (1 - 2 * bits[2]) * (1 + 1j) / np.sqrt(2)
    elif mode == "point":
        x = np.full(n, (1 + 1j) / np.sqrt(2))
        y = np.full(n, (1 + 1j) / np.sqrt(2))
    field = jones @ np.vstack([x, y])
    if pdl_db:
        r = 10 ** (-pdl_db / 20)
        axis = su2()
        g = np.diag([np.sqrt(2 / (1 + r * r)), r * np.sqrt(2 / (1 + r * r))])
        field = axis.conj().T @ g @ axis @ field
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    field = field + sigma * (rng.normal(size=field.shape) + 1j * rng.normal(size=field.shape))
    ex, ey = field
    s = np.vstack([
        abs(ex)**2 + abs(ey)**2,
        abs(ex)**2 - abs(ey)**2,
        2 * np.real(ex * np.conj(ey)),
        -2 * np.imag(ex * np.conj(ey)),
    ])
    mean = s.mean(axis=1)
    cov = np.cov(s[1:], bias=True)
    return mean, cov


def emit_cloud(group, mean, cov, top=None, ctx=0, open_gate=True):
    """Scale a float cloud so its largest covariance entry sits at top."""
    if top is None:
        top = 2.0 ** rng.uniform(8, 29)
    scale = top / np.max(np.diag(cov))
    m = mean * np.sqrt(scale)
    if m[0] > 65535:
        s2 = (65535 / m[0]) ** 2
        scale *= s2
        m = mean * np.sqrt(scale)
    if open_gate:
        emit(group, 0, ctx, m, cov * scale, conf_min=0, power_min=0)
    else:
        emit(group, 0, ctx, m, cov * scale)


# -----------------------------------------------------------------------------
# Lens clouds through random unitary channels
# -----------------------------------------------------------------------------
for i in range(150):
    mean, cov = cloud(su2(), esn0_db=rng.uniform(7, 30))
    emit_cloud("lens", mean, cov, ctx=i & 1)

for i in range(60):
    mean, cov = cloud(su2(), pdl_db=rng.uniform(0.5, 6.0), esn0_db=rng.uniform(10, 30))
    emit_cloud("lens_pdl", mean, cov, ctx=i & 1)

# -----------------------------------------------------------------------------
# Synthetic moments, random normals and eigenvalue spreads
# -----------------------------------------------------------------------------
for i in range(150):
    lam = scaled(2.0 ** rng.uniform(8, 29.5), rng.uniform(0.0, 0.45), rng.uniform(0.05, 1.0))
    n = random_unit()
    emit("direct", 0, i & 1, mean_for(lam[1], rng.uniform(0, 0.6)), direct_cov(n, *lam), conf_min=0, power_min=0)

# Reduced-precision sweeps: normals near the diagonals of the s1 s2 s3 frame,
# where every Jacobi rotation is near 45 degrees and the short CORDICs of the
# first two sweeps leave the largest residue, with the eigenvalue ratios at
# the limits of the measured set.
for i in range(100):
    signs = rng.choice([-1.0, 1.0], size=3)
    n = unit(signs + rng.normal(scale=0.05, size=3))
    ratio_low = rng.choice([0.0, 0.3, 0.55])
    ratio_mid = rng.choice([0.05, 0.5, 0.95, 1.0])
    lam = scaled(2.0 ** rng.uniform(10, 29.5), ratio_low, ratio_mid)
    emit("reduced", 0, i & 1, mean_for(lam[1]), direct_cov(n, *lam), conf_min=0, power_min=0)

# Smallest two eigenvalues within 1 % of each other, just short of a ball
for i in range(20):
    lam = scaled(2.0 ** rng.uniform(14, 29), rng.uniform(0.99, 0.997), rng.uniform(0.5, 1.0))
    emit("near_ball", 0, i & 1, mean_for(lam[1]), direct_cov(random_unit(), *lam),
         conf_min=0, power_min=0)

# -----------------------------------------------------------------------------
# Poles, +/-s2, +/-s3 and small tilts around each
# -----------------------------------------------------------------------------
for axis in range(3):
    for sign in (1.0, -1.0):
        for tilt in (0.0, 1e-3, -1e-3, 1e-2):
            n = np.zeros(3)
            n[axis] = sign
            n = unit(n + tilt * np.array([1.0, -0.7, 0.4]))
            lam = scaled(2.0 ** 24, 0.2, 0.5)
            emit("pole", 0, 0, mean_for(lam[1]), direct_cov(n, *lam), conf_min=0, power_min=0)

# -----------------------------------------------------------------------------
# Sweeps for seed continuity, consecutive jobs of one sweep are compared
# -----------------------------------------------------------------------------
lam = scaled(2.0 ** 26, 0.15, 0.6)
# atan2 branch (n2 < 0, n3 through zero)
for k in range(-12, 13):
    d = np.radians(0.25 * k)
    n = unit([0.3, -0.95 * np.cos(d), 0.95 * np.sin(d)])
    emit("sweep_branch", 0, 0, mean_for(lam[1], direction=[1, 0, 0]), direct_cov(n, *lam), conf_min=0, power_min=0)
# through +s3
for k in range(-12, 13):
    d = np.radians(0.25 * k)
    n = unit([np.sin(d), 0.0, np.cos(d)])
    emit("sweep_s3", 0, 0, mean_for(lam[1], direction=[1, 0, 0]), direct_cov(n, *lam), conf_min=0, power_min=0)
# around +s1
for k in range(0, 25):
    phi = np.radians(15 * k)
    d = np.radians(0.5)
    n = unit([np.cos(d), np.sin(d) * np.cos(phi), np.sin(d) * np.sin(phi)])
    emit("sweep_s1", 0, 0, mean_for(lam[1], direction=[1, 0, 0]), direct_cov(n, *lam), conf_min=0, power_min=0)

# seam n1 + n3 = 0, either hemisphere accepted
for k in range(10):
    t = rng.uniform(0, 2 * np.pi)
    n = unit([np.cos(t), np.sqrt(2) * np.sin(t), -np.cos(t)])
    emit("seam", 0, 0, mean_for(lam[1]), direct_cov(n, *lam), conf_min=0, power_min=0)

# -----------------------------------------------------------------------------
# Degenerate clouds, low confidence and the identity seed expected
# -----------------------------------------------------------------------------
for i in range(20):
    mean, cov = cloud(su2(), esn0_db=rng.uniform(7, 30), mode="line")
    emit_cloud("line", mean, cov, ctx=i & 1, open_gate=False)
for i in range(20):
    mean, cov = cloud(su2(), esn0_db=rng.uniform(7, 30), mode="point")
    emit_cloud("point", mean, cov, ctx=i & 1, open_gate=False)
for i in range(15):
    big = 2.0 ** rng.uniform(12, 28)
    small = big * rng.uniform(0.05, 0.6)
    lam = (small * rng.uniform(0.8, 1.0), small, big)
    emit("line_direct", 0, 0, mean_for(lam[2] / 2), direct_cov(random_unit(), *lam))
for i in range(15):
    lam = scaled(2.0 ** rng.uniform(10, 26), 0.2, 0.9)
    mean0 = 2.0 * np.sqrt(lam[1]) * rng.uniform(1.2, 3.0)
    if mean0 > 65535:
        continue
    emit("point_direct", 0, 0, [mean0, 0, 0, 0], direct_cov(random_unit(), *lam))
for i in range(10):
    lam = (2.0 ** 20, 2.0 ** 20, 2.0 ** 20)
    emit("ball", 0, 0, mean_for(lam[1]), direct_cov(random_unit(), *lam))

# conf_min swept over a fixed cloud
for cm in (0x1000, 0x6000, 0x9000, 0xB000, 0xC000, 0xFFFF):
    lam = scaled(2.0 ** 22, 0.35, 0.7)
    emit("conf_min", 0, 0, mean_for(lam[1]), direct_cov(random_unit(), *lam), conf_min=cm)
    # conf_min is sampled when the seed stage starts, so it is held past that
    lines.append("gap 200")
# power_min swept over a fixed lens whose largest eigenvalue is mean_0^2 / 2
for pm in (0x4000, 0x7000, 0x9000, 0xFFFF):
    lam = scaled(2.0 ** 22, 0.35, 0.9)
    emit("power_min", 0, 0, [np.sqrt(2 * lam[2]), 0, 0, 0], direct_cov(random_unit(), *lam),
         conf_min=0, power_min=pm)
    lines.append("gap 200")

# thresholds sampled when the seed stage starts, here by the job behind
for delta in (93, 94, 95):
    lam = scaled(2.0 ** 23, 0.2, 0.875)
    n = random_unit()
    emit("conf_sample", 0, 0, mean_for(lam[1]), direct_cov(n, *lam), delay=200,
         conf_min=0xFFFF, power_min=0)
    emit("conf_sample", 0, 1, mean_for(lam[1]), direct_cov(n, *lam), delay=delta,
         conf_min=0, power_min=0)
    lines.append("gap 200")

# -----------------------------------------------------------------------------
# Timing: back-to-back jobs, payload jobs, preemption, reset
# -----------------------------------------------------------------------------
def timing_job(group, kind, ctx, delay):
    lam = scaled(2.0 ** 23, 0.2, 0.6)
    emit(group, kind, ctx, mean_for(lam[1]), direct_cov(random_unit(), *lam), delay=delay)


lines.append("gap 200")
for i in range(6):
    timing_job("interval", 0, i & 1, II)
lines.append("gap 200")

# payload job on an idle solver, then one offered while busy
timing_job("payload_idle", 1, 0, 200)
timing_job("payload_busy", 1, 0, 5)
lines.append("gap 200")

# preamble job behind a payload job
for delta in (1, 10, 30, 40, 48, 49, 50, 51, 60, 80, 100):
    timing_job("preempt_payload", 1, 0, 200)
    timing_job("preempt_preamble", 0, 1, delta)
    lines.append("gap 200")

# payload job just inside and just past the interval behind a preamble job
for delta in (48, 52):
    timing_job("payload_age", 0, 0, 200)
    timing_job("payload_age", 1, 1, delta)
    lines.append("gap 200")

# payload jobs back to back, only those offered on idle are solved
for i in range(8):
    timing_job("payload_stream", 1, 0, 15)
lines.append("gap 200")

# two preamble jobs in flight with a payload job offered between them
timing_job("inflight", 0, 0, 10)
timing_job("inflight_payload", 1, 0, 20)
timing_job("inflight", 0, 1, II - 20)
lines.append("gap 200")

# reset with a job in flight, and a job in the first cycle after it
timing_job("reset_victim", 0, 0, 10)
lines.append("reset 50 3")
timing_job("after_reset", 0, 1, 1)
lines.append("gap 200")

with open(sys.argv[1], "w") as out:
    out.write("\n".join(lines) + "\n")
