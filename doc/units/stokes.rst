7.4 osd_stokes
--------------

The Stokes estimator finds the polarization state of each burst from its live
preamble, following "Polarization demultiplexing in Stokes space", sections
3.2 and 4. Every cycle it maps a fixed subset of the front-end samples to
Stokes vectors and accumulates their mean and second moments over a window of
15 live cycles. A shared solver turns the moments into the normal of the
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
(cos 2A, sin 2A cos D, sin 2A sin D). Pair j of a cycle (j = 0 to P/2 - 1)
takes sample 4 j + (j mod 2) of the live bus, so both sample phases of a
symbol appear equally. With xr, xi, yr and yi the signed 10-bit samples, the
Stokes vector is computed exactly as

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
of (s1, s2, s3). Products are floored by 2^5 before the lane trees, and the
tree sum of each cycle is scaled by 2^-h before the window sum, which keeps
every adder within 32 bits. With h = max(log2(P/2) - 1, 1) and
B = P/4 + 2^(h-1), the window sums are

  S_k = sum over cycles and pairs of s_k (k = 0 to 3),
  Q_ab = sum over cycles of floor((T_ab + B) / 2^h),
  T_ab = sum over pairs of floor(s_a s_b / 32).

The window holds N = 15 P/2 pairs. Division by 15 uses
f(v) = v + floor(v / 16) + floor(v / 256) + floor(v / 4096), which is
16 v / 15 within a relative 2^-16. The solver input is then

  mean_k = floor(f(floor(S_k / (P/2))) / 16),
  cov_ab = f(Q_ab) - mean_a mean_b, saturated to 32 bits.

mean_k is the window mean of s_k and cov_ab the covariance of s_a and s_b
about the mean, both in Stokes units. The moments reach the solver 7 cycles
after the last window cycle at P = 8 and 9 cycles after it at P = 64.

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
     - confidence threshold, U0.16, sampled when the seed stage starts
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
the covariance up to scale, except for the point test, which relates it to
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

The PDL runs beside the first engine and is ready before it finishes.

Eigen-solve
~~~~~~~~~~~

The covariance is shifted so that the leading one of c11 | c22 | c33 lies at
bit 12, and the off-diagonals are then limited to +/-2^14. The matrix enters
the engines with 16 integer and 8 fraction bits, and the eigenvector matrix V
starts as the identity with 1.0 = 2^22.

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
covariance, the result is confident when both of these hold:

* ``conf_ratio`` = floor(65536 lambda_min / lambda_mid) < ``conf_min``
  (0xFFFF when lambda_min >= lambda_mid or lambda_mid <= 0), so the cloud is
  flat, not a line or a ball;
* 4 lambda_mid >= mean_0^2, so the cloud is not a point.

A lens from two independent signals of equal power has lambda_mid near
mean_0^2 / 2, and a PDL of 6 dB lowers it to about 0.32 mean_0^2. A point
has only noise in lambda_mid and stays below 0.28 mean_0^2 down to
Es/N0 = 7 dB. A line has lambda_min close to lambda_mid, because both come
from noise. A result that is not confident carries the identity seed
(a = 1, b = 0) and ``confident`` low, and keeps its ``conf_ratio`` and PDL.
The ratio comes from a two-bit-per-cycle restoring divider on the solver's
own eigenvalues.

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
the solver checks against them. The worst cases measured come from four sets
of 3,034 moment sets compared with NumPy's eigh. Each set holds the poles,
+/-s2, +/-s3 and the seam and 3,000 random normals at scales from 2^8 to
2^29, with lambda_min / lambda_mid up to 0.55 and lambda_mid / lambda_max
down to 0.05 (0.85 in one lens-shaped set).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Worst measured
   * - ``out_normal`` against the eigenvector of the smallest eigenvalue
     - 0.5 degrees
     - 0.097 degrees
   * - Stokes vector of (conj(a), conj(b)) against the same eigenvector
     - 0.5 degrees
     - 0.095 degrees
   * - abs(a)^2 + abs(b)^2 - 1 (and so the determinant of M)
     - 8 LSB of 2^-14
     - 2.6 LSB
   * - ``conf_ratio`` against lambda_min / lambda_mid
     - 0.004
     - 0.0024
   * - PDL against the formula on the input means
     - 0.02 dB
     - 0.006 dB

Near ``conf_min`` the confidence flag follows the hardware ratio, so a
reference within the ratio bound of the threshold may differ.

Estimates in noise
~~~~~~~~~~~~~~~~~~

The figures below come from a floating-point model of the window (P = 64,
480 pairs, QPSK with root-raised-cosine pulses of roll-off 0.5, random
polarization, noise over the full sampled band). The crosstalk is the power
that the seed leaves in the wrong output at DC, and the ratio is
lambda_min / lambda_mid. Each row holds 200 bursts.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Dispersion
     - DGD (symbols)
     - Crosstalk median
     - Crosstalk 99 %
     - Ratio median
     - Ratio max
   * - noiseless
     - none
     - 0
     - -41 dB
     - -33 dB
     - 0.15
     - 0.19
   * - 7 dB
     - none
     - 0
     - -25 dB
     - -17 dB
     - 0.56
     - 0.75
   * - 7 dB
     - 340 ps/nm
     - 0
     - -19 dB
     - -4.5 dB
     - 0.78
     - 0.99
   * - 7 dB
     - 340 ps/nm
     - 0.5, even split
     - -9.7 dB
     - -3.2 dB
     - 0.88
     - 0.99

Noise and dispersion both fill the cloud towards a ball, so the ratio of a
lens at the acquisition point lies well above the reset value of
``conf_min`` (0.5). With that value every line and point in the model is
rejected at 7, 14 and 100 dB, and so are most lenses at 7 dB, which then
start from the identity seed. With ``conf_min`` at 0.95 all lenses are
accepted, and so are most lines at 7 dB and about 30 % of the points there.

Unit timing
~~~~~~~~~~~

The preamble result leaves on ``acq`` as a one-cycle ``stk_valid`` with
``stk_ctx`` and all fields, at t0 + 141 at P = 8 and t0 + 143 at P = 64, so
the deadline of t0 + 150 holds with a margin of 7 cycles. A payload result
leaves on ``reseed`` as a one-cycle ``valid`` with ``confident``, the seed,
``epoch`` and ``cycle`` (the live cycle of the last window cycle), 125
cycles after that cycle at P = 8 and 127 at P = 64. The first engine holds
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
