7.4 osd_stokes
--------------

The Stokes estimator finds the polarization state of each burst from its live
preamble, following "Polarization demultiplexing in Stokes space", sections
3.2 and 4. Every cycle it maps all 2P front-end samples to Stokes vectors and
accumulates their mean and second moments over a window of 15 live cycles. A shared solver turns the moments into the normal of the
Stokes cloud by a cyclic Jacobi eigen-solve, converts the normal into the seed
a, b of the matrix M = [[a, b], [-conj(b), conj(a)]] by CORDIC angles, and
adds a confidence flag, the eigenvalue ratio and the PDL. Preamble results go
to the burst sequencer on ``acq``, and estimates over payload windows go to
the tap update on ``reseed``.

The unit holds one accumulator and one solver. The solver is pipelined in
three engines, so up to three jobs are in flight and both acquisition
contexts are always served. The estimators are invariant to scale and work on
the unscaled front-end samples.

Stokes mapping
~~~~~~~~~~~~~~

The convention is that of the reference, with x and y the received fields:

  s0 = abs(x)^2 + abs(y)^2, s1 = abs(x)^2 - abs(y)^2,
  s2 = 2 Re(x conj(y)), s3 = -2 Im(x conj(y)).

A pure state (cos A, sin A exp(j D)) therefore maps to
(cos 2A, sin 2A cos D, sin 2A sin D). Every sample j of the live bus
(j = 0 to 2P - 1) is used. With xr, xi, yr and yi the signed 10-bit samples,
the Stokes vector is computed exactly as

  s0 = floor((xr^2 + xi^2 + yr^2 + yi^2) / 32),
  s1 = floor((xr^2 + xi^2 - yr^2 - yi^2) / 32),
  s2 = min(floor((xr yr + xi yi) / 16), 32767),
  s3 = floor((xr yi - xi yr) / 16).

This is the Stokes vector truncated to 16 bits, in units of 32 front-end
LSB squared, with s0 unsigned and s1 to s3 signed. The floor of each
component adds a constant to the mean and cancels in the covariance.

Windows
~~~~~~~

A preamble window opens in the cycle of ``acq.start`` (t0 + 2) and takes that
cycle and the next 14 (t0 + 2 to t0 + 16). It runs to its end whatever
happens on the bus, and its job carries ``acq.ctx``. A cycle with
``live.valid`` low adds nothing but still counts.

When ``payload_stokes_enable`` is set, payload windows of 15 cycles open back
to back at live cycles 32 + 15 w (w = 0, 1, ...) while ``acq.live_active`` is
high. A payload window is abandoned when ``acq.live_active`` drops before its
last cycle or when ``acq.start`` arrives, because the preamble window takes the
accumulator. Its job carries ``acq.live_epoch`` from its first cycle and
``acq.live_cycle`` of its last cycle.

Moments
~~~~~~~

The accumulator sums, per window, the four components and the six products
of (s1, s2, s3). Products are floored by 2^7 before the lane trees, and the
tree sum of each cycle is scaled by 2^-h before the window sum, which keeps
every adder within 32 bits at 2P lanes. With h = log2(2P) - 3 and
B = P + 2^(h-1), the window sums are

  S_k = sum over cycles and samples of s_k (k = 0 to 3),
  Q_ab = sum over cycles of floor((T_ab + B) / 2^h),
  T_ab = sum over samples of floor(s_a s_b / 128).

The window holds N = 30 P samples. Division by 15 uses
f(v) = v + floor(v / 16) + floor(v / 256) + floor(v / 4096), which is
16 v / 15 within a relative 2^-16. The solver input is then

  mean_k = floor(f(floor(S_k / (2P))) / 16),
  cov_ab = f(Q_ab) - mean_a mean_b, saturated to 32 bits.

mean_k is the window mean of s_k and cov_ab the covariance of s_a and s_b
about the mean, both in Stokes units. The moments reach the solver 8 cycles
after the last window cycle at P = 8 and 10 cycles after it at P = 64.

The mapping needs 8 multipliers of 10 x 10 bits per sample and the moments 6
of 16 x 16 bits, so the unit holds 2P times 14 multipliers (1,792 at
P = 64).

The mapping and the six products of one sample form the lane module
``osd_stokes_lane``, which is placed 2P times (``g_lane[j]``) in
``osd_stokes_accum``. Its three register stages hold the field products, the
Stokes vector and the moment products with a copy of the vector. The ten lane
trees (``osd_stokes_tree``), the window accumulators and the close stay in
``osd_stokes_accum``.

Solver ports
~~~~~~~~~~~~

``osd_stokes_solver`` has its own ports and can be driven alone. They are
listed in the following table. All inputs are sampled in the cycle of
``in_valid``, and the outputs are valid in the cycle of ``out_valid``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - clock, synchronous reset
   * - ``in_valid``
     - in
     - 1
     - moments present, one cycle per job
   * - ``in_ctx``
     - in
     - 1
     - acquisition context, returned with the result
   * - ``in_kind``
     - in
     - 1
     - 0 preamble job, 1 payload job
   * - ``in_tag``
     - in
     - ``JOB_TAG_W``
     - returned with the result (17 in this unit)
   * - ``in_mean[k]``
     - in
     - 4 x 16
     - mean of s_k, k = 0 unsigned, k = 1 to 3 signed
   * - ``in_cov[k]``
     - in
     - 6 x 32
     - covariance, signed, in the order c11, c22, c33, c12, c13, c23
   * - ``conf_min``
     - in
     - 16
     - least lambda_mid / lambda_max of a lens, U0.16, sampled when the seed
       stage starts
   * - ``power_min``
     - in
     - 16
     - least lambda_max / mean_0^2 of a lens, U0.16, sampled with
       ``conf_min``
   * - ``idle``
     - out
     - 1
     - a payload job offered now is taken
   * - ``out_valid``
     - out
     - 1
     - result present, one cycle
   * - ``out_ctx``, ``out_kind``, ``out_tag``
     - out
     -
     - from the job
   * - ``out_a_re``, ``out_a_im``, ``out_b_re``, ``out_b_im``
     - out
     - 4 x 16
     - seed, signed, 1.0 = 16384, identity when not confident
   * - ``out_confident``
     - out
     - 1
     - the cloud is a lens
   * - ``out_conf_ratio``
     - out
     - 16
     - smallest over middle eigenvalue, U0.16
   * - ``out_pdl``
     - out
     - 16
     - PDL, dB, signed Q8.8
   * - ``out_normal[k]``
     - out
     - 3 x 16
     - unit normal (n1, n2, n3) after the hemisphere choice, signed,
       1.0 = 16384

Indices 1 to 3 of the covariance refer to s1 to s3. The solver only needs
the covariance up to scale, except for the power test, which relates it to
mean_0 squared. Any symmetric positive semi-definite matrix with diagonal
entries below 2^31 is accepted.

Solver timing
~~~~~~~~~~~~~

``out_valid`` follows ``in_valid`` by exactly 118 cycles. A preamble job
enters the first engine two cycles after ``in_valid``. The first engine is
busy for 48 cycles per job and the others for less, so a new job can be
offered every 49 cycles (the initiation interval). Preamble jobs must be at
least 49 cycles apart, which legal burst spacing guarantees with a wide
margin.

A payload job is taken only when ``idle`` is high, and otherwise it is
dropped without a result. A preamble job is always taken. It drops a payload
job that is still in the front or the first engine, and that job gives no
result. A payload job already in the second engine or the seed stage
finishes, because it leaves those before the preamble job arrives there.

The stages are listed in the following table, in cycles after ``in_valid``.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Step
   * - 0
     - moments taken, negative diagonals clamped to zero
   * - 1
     - leading bit, mean_0 squared
   * - 2
     - block-floating shift, first engine loaded
   * - 3 to 50
     - sweeps 1 and 2, six rotations of 8 cycles
   * - 51
     - handover to the second engine
   * - 52 to 93
     - sweep 3, three rotations of 14 cycles
   * - 94 to 117
     - normal, hemisphere, angle chain, seed, confidence
   * - 118
     - ``out_valid``

The PDL runs beside the first engine, one CORDIC iteration per cycle, and
is ready about 42 cycles after ``in_valid``, before that engine finishes.

Eigen-solve
~~~~~~~~~~~

The covariance is shifted so that the leading one of c11 | c22 | c33 lies at
bit 12 of the integer part, and the off-diagonals are then limited to
+/-2^14. The matrix enters the engines with 16 integer and 8 fraction bits,
and the fraction bits are taken from the covariance wherever it has them, so
a large covariance keeps 21 significant bits. The eigenvector matrix V starts
as the identity with 1.0 = 2^22. The smallest eigenvector of a thick cloud
(lambda_min close to lambda_mid) moves by the input error over the gap
lambda_mid - lambda_min, and with 13 significant bits it tilted by up to 4
degrees at lambda_min / lambda_mid = 0.99.

The sweeps are cyclic Jacobi over the pairs (1, 2), (1, 3), (2, 3). Sweeps 1
and 2 use CORDICs of 6 iterations (shifts 1 to 6), and sweep 3 uses 12
(shifts 1 to 12). Each rotation is applied as microrotations
J_i = [[1, s t], [-s t, 1]] with t = 2^-i and s = +/-1 on both sides of the
2 x 2 block (A <- J_i^T A J_i) and on one side of the rest of the two rows
and columns and of V. The direction s is the sign of the block's
off-diagonal times the sign of a_qq - a_pp at the start of the rotation, so
the block is its own vectoring path and the rotation stays within 45
degrees. Every entry is multiplied at load by the reciprocal gain of its
path, so the rotation is orthogonal to within rounding. An angle that is
short after 6 iterations only leaves an off-diagonal residue, which the next
sweeps remove. Each rotation takes a load cycle, a scale cycle and one cycle
per iteration. The load splits each entry into its top 16 bits and its low
8 bits and multiplies both by the gain, and the scale cycle adds the two
products. A single multiplier on the top 16 bits tilted the normal by up to
0.4 degrees for clouds with a small eigenvalue gap.

Sweep 3 starts with the pair that does not contain the smallest diagonal
entry, and the two pairs that contain it follow in ascending order. For a
lens the two larger eigenvalues are nearly equal, so the rotation inside that
pair can be large. Done last, it would move the residue of sweep 2 from one
element of the normal's row into another that was already cleared. The
normal is the column of V at the smallest diagonal entry.

Seed from the normal
~~~~~~~~~~~~~~~~~~~~

The normal n = (n1, n2, n3) is first negated when n1 + n3 < 0. Then

  D = atan2(n3, n2), 2A = atan2(sqrt(n2^2 + n3^2), n1),
  a = cos A, b = sin A exp(-j D).

M maps the received fields to Xout = a x + b y, the polarization whose
Stokes vector is n, and Yout = -conj(b) x + conj(a) y, the one at -n, so it
separates the two transmitted polarizations up to a swap and a phase per
row. For a unit normal the same seed is

  a = sqrt((1 + n1) / 2), b = (n2 - j n3) / sqrt(2 (1 + n1)),

which is the form to check against. In hardware, D comes from vectoring
(n2, n3) over 12 iterations, with a quarter turn first when n2 < 0. A
follower vector starting at (1, 0) takes the same microrotations and ends at
exp(-j D), so no angle is stored. 2A comes from a double-rotation vectoring
of (n1, sqrt(n2^2 + n3^2)) over 12 iterations, whose follower turns by half
the angle and ends at (cos A, sin A). Then b is sin A times exp(-j D).

The seed is continuous in the normal everywhere except at n = -s1, where D
is undefined and abs(b) = 1. At +s1, D is undefined as well, but abs(b) =
sin A goes to zero, so b is continuous. The atan2 branch at n2 < 0, n3 = 0 and
the +/-s3 axis (A = 45 degrees, D = +/-90 degrees) need no care, because D
is only used through exp(-j D). The hemisphere choice keeps n at least 45
degrees from -s1, and it maps -s1 to +s1 and -s3 to +s3, so the poles and
+/-s3 lie inside the continuous region. A seam remains on the great circle
n1 + n3 = 0, which runs through +/-s2. Across it the seeds of n and -n differ
by a row swap and row phases, so they separate the same two polarizations. A
seam cannot be avoided, because no continuous unitary seed exists over the
whole sphere of normals.

Confidence and PDL
~~~~~~~~~~~~~~~~~~

With lambda_min <= lambda_mid <= lambda_max the eigenvalues of the
covariance, the result is confident when all of these hold:

* floor(65536 lambda_mid / lambda_max) >= ``conf_min`` (0xFFFF when
  lambda_mid >= lambda_max or lambda_max <= 0), so the cloud is not a line;
* 65536 lambda_max >= ``power_min`` mean_0^2, so the cloud is not a point;
* ``conf_ratio`` < 0xFFBE (lambda_min / lambda_mid below 0.999), so the
  cloud is not a ball.

A lens from two independent signals of equal power has lambda_mid and
lambda_max both near mean_0^2 / 2. A line has most of its spread along one
axis, and a point has only noise, which keeps lambda_max below
0.29 mean_0^2 at Es/N0 = 7 dB. The smallest eigenvalue is only used to
reject a ball, whose normal the moments do not define. Noise and dispersion
lift it towards lambda_mid in a lens as much as in a line or a point, and a
lens at 7 dB with half a symbol of DGD reaches lambda_min / lambda_mid =
0.996, so no lower limit on the ratio separates the cases. The limit 0xFFBE
is fixed, because the accuracy of the normal is only specified below it.

``conf_ratio`` = floor(65536 lambda_min / lambda_mid) is still reported
(0xFFFF when lambda_min >= lambda_mid or lambda_mid <= 0). Both ratios come
from two-bit-per-cycle restoring dividers on the solver's own eigenvalues.
The product power_min mean_0^2 is formed from the two 16-bit halves of
mean_0^2, and the low product is truncated by 2^16, so the threshold is low
by less than one unit. A result that is not confident carries the identity
seed (a = 1, b = 0) and ``confident`` low, and keeps its ``conf_ratio`` and
PDL.

The reset values are 0xC800 (0.781) for ``conf_min`` and 0x6000 (0.375) for
``power_min``. Their effect is listed in the following table, measured with a
floating-point model of the window at P = 64 on bursts of the reference
model (340 ps/nm, DGD uniform up to half a symbol, 15 dB power spread,
+/-2 GHz). The line and point modes are those of the reference model.

.. list-table::
   :header-rows: 1

   * - Cloud
     - Es/N0
     - Bursts
     - Confident
   * - lens
     - 7 dB
     - 1,000
     - 100 %
   * - lens, DGD half a symbol, even split
     - 7 dB
     - 500
     - 100 %
   * - lens, PDL 3 dB
     - 7 dB
     - 500
     - 100 %
   * - lens, PDL 4 dB
     - 7 dB
     - 500
     - 98 %
   * - lens, PDL 6 dB
     - 7 dB
     - 500
     - 57 %
   * - lens, PDL 4 dB
     - 20 dB
     - 300
     - 63 %
   * - line
     - 7 dB
     - 1,500
     - 9 %
   * - line
     - 14 dB
     - 300
     - 0 %
   * - point
     - 5, 7, 14 dB
     - 1,800
     - 0 %

PDL lowers lambda_mid / lambda_max, and less so in noise, which fills the
cloud towards a ball. Where PDL of 4 dB or more is expected, ``conf_min`` can
be lowered to 0xA666 (0.65), which accepts 99.7 % of the lenses with 4 dB of
PDL at 20 dB but also 83 % of the lines at 7 dB.

At P = 8 the window holds 240 vectors instead of 1,920. The spread of both
ratios then grows, and only 71 % of the lenses at 7 dB would pass 0xC800. The
layout build therefore resets ``conf_min`` to 0x999A (0.600) and
``power_min`` to 0x6800 (0.406). The thresholds sit where the lens and line
distributions of lambda_mid / lambda_max, and the lens and point
distributions of lambda_max / mean_0^2, cross at 240 vectors. At 7 dB the
line accepted at 0x999A is as frequent as at P = 64 with 0xC800. The
distributions were taken from the double-precision window of the reference
model at P = 8 (4,000 bursts per row, DGD uniform up to half a symbol, 15 dB
power spread, +/-2 GHz, 340 ps/nm) and are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cloud
     - Es/N0
     - lambda_mid / lambda_max, 0.1 % and 1 % points
     - lambda_max / mean_0^2, extremes
     - Confident at the P = 8 reset
   * - lens
     - 5 dB
     - 0.558, 0.619
     - 0.463 lowest
     - 99.4 %
   * - lens
     - 7 dB
     - 0.572, 0.623
     - 0.438 lowest
     - 99.6 %
   * - lens
     - 20 dB
     - 0.618, 0.679
     - 0.460 lowest
     - 99.95 %
   * - line
     - 7 dB
     - 99 % point 0.729
     - 0.534 lowest
     - 8.7 %
   * - line
     - 14 dB
     - 99 % point 0.538
     - 0.625 lowest
     - 0.25 %
   * - line
     - 20 dB
     - 99 % point 0.494
     - 0.643 lowest
     - 0.13 %
   * - point
     - 5 dB
     - not used
     - 0.456 highest
     - 5.4 %
   * - point
     - 7 dB
     - not used
     - 0.357 highest
     - 0 %

The PDL is taken from the offset of the cloud. With
r = sqrt(mean_1^2 + mean_2^2 + mean_3^2) / mean_0, it is

  PDL = 10 log10((1 + r) / (1 - r)) dB,

reported in signed Q8.8 and saturated at 0x7FFF once r reaches
65535/65536. The hardware
normalizes the means, takes the magnitude by two vectorings, divides, and
interpolates a table of 257 points over r in steps of 1/256
(``osd_stokes_pdl_table.sv``, written by ``osd_stokes_pdl_table.py``). Note
that unpolarized noise lowers r and the finite window raises it, so the
figure is biased low at poor SNR and high for short windows. A window at
P = 8 without PDL reads about 1 dB and one at P = 64 about 0.3 to 0.5 dB.

Accuracy
~~~~~~~~

The bounds below apply to every confident result, and the verification of
the solver checks against them. The worst cases measured come from 2,097
moment sets compared with NumPy's eigh, with both thresholds at zero so that
every result is confident. They are the 597 non-degenerate sets of the
solver testbench (poles, +/-s2, +/-s3, the seam, sweeps and random normals
at scales from 2^8 to 2^29) and 1,500 thick clouds, of which 1,200 are
random normals with lambda_min / lambda_mid from 0.55 to 0.999 and
lambda_mid / lambda_max from 0.78 to 1, and 300 are QPSK clouds at Es/N0 of
3 to 9 dB.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Worst measured
   * - ``out_normal`` against the eigenvector of the smallest eigenvalue,
       lambda_min / lambda_mid below 0.99
     - 0.5 degrees
     - 0.106 degrees
   * - the same, lambda_min / lambda_mid from 0.99 to 0.999
     - 0.5 degrees
     - 0.465 degrees
   * - Stokes vector of (conj(a), conj(b)) against the same eigenvector
     - 0.5 degrees
     - 0.480 degrees (0.125 below 0.99)
   * - abs(a)^2 + abs(b)^2 - 1 (and so the determinant of M)
     - 8 LSB of 2^-14
     - 2.5 LSB
   * - ``conf_ratio`` against lambda_min / lambda_mid
     - 0.004
     - 0.0013
   * - PDL against the formula on the input means
     - 0.02 dB
     - 0.006 dB

Closer to a ratio of one the normal is not defined by the moments, and the
ball limit of the confidence rule keeps such results out of the bound.

Near ``conf_min`` the confidence flag follows the hardware ratio
lambda_mid / lambda_max, so a reference within the ratio bound of the
threshold may differ. The same holds within 1 % of mean_0^2 of the power
threshold.

Estimates in noise
~~~~~~~~~~~~~~~~~~

The window uses every sample of the live bus. These are half-symbol samples
before timing recovery and dispersion compensation, so dispersion thickens
the lens, and the smallest eigenvector is only as good as the number of
samples allows. The figures below compare the normal error against the
channel's true normal for this window and for one of P/2 samples per cycle
(sample 4 j + (j mod 2)). They come from the same floating-point model as
the confidence table, at P = 64 with 340 ps/nm unless stated otherwise.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Channel
     - Bursts
     - Error rms, P/2 samples
     - Error 99 %, P/2 samples
     - Error rms, 2P samples
     - Error 99 %, 2P samples
   * - noiseless
     - no dispersion, no DGD
     - 300
     - 1.0 degrees
     - 2.0 degrees
     - 0.4 degrees
     - 0.9 degrees
   * - noiseless
     - no DGD
     - 300
     - 5.2 degrees
     - 9.9 degrees
     - 2.4 degrees
     - 3.8 degrees
   * - 7 dB
     - no dispersion, no DGD
     - 500
     - 7.0 degrees
     - 14.5 degrees
     - 3.4 degrees
     - 7.4 degrees
   * - 7 dB
     - no DGD
     - 500
     - 17.5 degrees
     - 46.4 degrees
     - 8.1 degrees
     - 16.7 degrees
   * - 7 dB
     - DGD uniform up to half a symbol
     - 1,000
     - 23.5 degrees
     - 72.2 degrees
     - 11.9 degrees
     - 32.0 degrees
   * - 7 dB
     - DGD half a symbol, even split
     - 500
     - 41.7 degrees
     - 88.4 degrees
     - 25.0 degrees
     - 62.7 degrees

With 2P samples lambda_mid / lambda_max of a lens at 7 dB stays at or above
0.79, where P/2 samples reach down to 0.68. Noise lifts the smallest
eigenvalue, so lambda_min / lambda_mid of such a lens still lies between
0.69 and 0.98, and 0.52 to 0.57 without noise at 340 ps/nm.

Unit timing
~~~~~~~~~~~

The preamble result leaves on ``acq`` as a one-cycle ``stk_valid`` with
``stk_ctx`` and all fields, at t0 + 142 at P = 8 and t0 + 144 at P = 64, so
the deadline of t0 + 150 holds with a margin of 6 cycles. A payload result
leaves on ``reseed`` as a one-cycle ``valid`` with ``confident``, the seed,
``epoch`` and ``cycle`` (the live cycle of the last window cycle), 126
cycles after that cycle at P = 8 and 128 at P = 64. The first engine holds
the preamble job until about live cycle 75, so the first two payload windows
of a burst are dropped, and later one window in four is solved.

The fields of the reseed port are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``valid``
     - one cycle per payload result
   * - ``epoch``
     - ``acq.live_epoch`` at the first window cycle
   * - ``cycle``
     - ``acq.live_cycle`` at the last window cycle
   * - ``a_re`` to ``b_im``
     - seed, identity when not confident
   * - ``confident``
     - as for the preamble

Checks
~~~~~~

The checker ``osd_stokes_sva`` holds the assertions listed in the following
table. It takes the acquisition and reseed signals and, from the solver, its
input valid and kind, the start, busy and done flags of the first engine, the
busy flag of the second engine and the drop signal.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_delivery_bound``
     - a preamble result of each context arrives within 148 cycles of
       ``acq.start`` (t0 + 150)
   * - ``a_context_free``, ``a_result_expected``
     - a context is not restarted while pending, and no result arrives
       unasked
   * - ``a_seed_unitary``, ``a_reseed_unitary``
     - abs(a)^2 + abs(b)^2 within 8 LSB of one
   * - ``a_low_confidence_identity``
     - a result that is not confident carries the identity seed
   * - ``a_solver_interval``
     - the first engine holds a job for less than 76 cycles
   * - ``a_preamble_starts``
     - a preamble job enters the first engine two cycles after its moments,
       whatever payload job is in the solver
   * - ``a_second_engine_free``
     - the second engine is free when the first hands over
