7.3 osd_timing
--------------

The timing unit estimates the clock phase of each burst from the live
preamble, and on the main path it applies the burst gain and resamples the
delay-line output with a cubic interpolator, so that the even output samples
are the symbol centres. The main path is exactly 13 cycles (``LAT_TIMING``)
long, and the sideband travels with the data. The main path also
interpolates the preamble snapshot of the half-symbol trial, holds it, and
replays it to the equalizer ahead of the burst.

Clock phase estimate
~~~~~~~~~~~~~~~~~~~~

The estimate follows from the cyclostationarity of the received field. With
symbol centres at sample positions 2 (n + tau), the expected product
v(t) v(t)^H of the field vector v = (x, y) has a line at the symbol rate. At
two samples per symbol its in-phase part is the alternating sum of v_k v_k^H,
and the quadrature part follows from the alternating sum of the adjacent
products v_k v_(k+1)^H. For a real pulse both terms carry the same clock
phase, so the complex line matrix is

  L = sum_k (-1)^k v_k v_k^H + j sum_k (-1)^k H(v_k v_(k+1)^H),

where H() keeps the real part of the diagonal and completes the matrix
Hermitian from the upper cross term. In expectation L = c U D U^H
exp(j 2 pi tau) with U the principal states and D = diag(exp(j theta),
exp(-j theta)) for a DGD of theta / pi symbols, so the determinant
Z = 4 det L = C0^2 - C1^2 - C2^2 - C3^2 (C_i the Stokes components of L) does
not depend on the polarization or on the DGD, while the trace C0 = tr L fades
as cos(theta). The phase is

  tau = arg(Z) / (4 pi), plus one half when abs(arg(C0) - 2 pi tau) > pi / 2.

For roll-off 0.5 the quadrature term is 1 / 1.06 of the exact weight, and the
weight is taken as 1. That leaves a phase error below 0.006 symbols.

The sums run over samples 0 to P - 1 of every cycle, with sample P as the
partner of sample P - 1, for live cycles t0 + 2 to t0 + 30 (29 cycles). Terms
with a negative sign enter one's complemented, and each accumulator starts at
29 P to cancel the resulting offset. The line strength is

  rho = sqrt(abs(Z)) / S,

where S is the sum of abs(x)^2 + abs(y)^2 over the same samples, and the line
is weak when rho < ``clk_line_min`` / 2^16.

The stages after the last window cycle te are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - te + 1
     - 16 products per sample
   * - te + 2 to te + 4
     - adder trees (three stages at P = 64, two at P = 8)
   * - te + 5
     - last tree level and accumulation
   * - te + 6
     - normalization by the power and the determinant products
   * - te + 7
     - determinant sums
   * - te + 8 to te + 10
     - six CORDIC iterations, half angle, half-symbol choice, line test

The 16 products of one sample and its partner (stage te + 1) form the lane
module ``osd_timing_line_lane``, which is instantiated P times.

``acq.clk_valid`` is asserted for one cycle at t0 + 40 at P = 64 (t0 + 39 at
P = 8) with ``clk_ctx``, ``clk_phase`` and ``clk_weak``. The six iterations
leave an angle error below 0.0025 symbols.

The half is chosen one cycle early on the angle of Z after four iterations,
while the phase is halved from the angle after six. Near a clock phase of 0
or 0.5 symbol the last two iterations can carry the angle of Z across zero,
which moves the halved angle by half a symbol. The top two bits of both
angles detect this case (one in the first quadrant, the other in the last),
and the half-symbol choice is then inverted. The real part of the determinant
adds three differences in one stage through a carry-save row and one
carry-propagate adder. The normalization shift is taken from the running
power one cycle before the window closes, with one bit of headroom. It is
registered as a one-hot select and as the mask of the bits that must equal
the sign, so the normalization ahead of the determinant products needs no
barrel shifter and tests the saturation beside the selection. The CORDIC
takes the determinant divided by 32 in 30 bits. In each CORDIC stage the
result of the second iteration is formed for both of its directions as one
sum of four shifted stage inputs, with the carry out of the bits that the
second shift drops. Each sum takes carry-save rows and one carry-propagate
adder, and the sign of the first iteration's y (or z) only selects, so no
carry chain follows another. The split of the shifted sum is exact while no
value wraps, and with entries of at most 2^15 the values stay below 0.7 times
2^29 in the determinant CORDIC and below 2^18 in the 20-bit CORDIC of C0.
One estimate runs at a time, and a new ``acq.start`` restarts it.

The figures below were obtained with a floating-point model of this
estimator (P = 64, RRC roll-off 0.5 pulses, random polarization, 60 bursts per
row, noise over the full sampled band). The last column gives the
line strength rho. For a DGD of half a symbol the error is taken modulo half
a symbol, because the two halves are equivalent there.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Dispersion
     - DGD (symbols)
     - Error rms (symbols)
     - Error 99 % (symbols)
     - rho median
   * - noiseless
     - none
     - 0
     - 0.0033
     - 0.005
     - 0.31
   * - 7 dB
     - none
     - 0 to 0.45
     - 0.010 to 0.012
     - 0.022 to 0.033
     - 0.17
   * - 7 dB
     - none
     - 0.5
     - 0.013
     - 0.037
     - 0.18
   * - 7 dB
     - 340 ps/nm
     - 0
     - 0.025
     - 0.059
     - 0.078
   * - 7 dB
     - 340 ps/nm
     - 0.25
     - 0.031
     - 0.064
     - 0.076
   * - 7 dB
     - 340 ps/nm
     - 0.4
     - 0.136
     - 0.49
     - 0.08
   * - 7 dB
     - 340 ps/nm
     - 0.5, even split
     - 0.045
     - 0.15
     - 0.08

With dispersion and a DGD near half a symbol the trace is too weak to pick
the half reliably, and some bursts receive the phase half a symbol off. The
equalizer then has to absorb it. Noise alone gives rho of about
1 / sqrt(29 P), which is 0.023 at P = 64. The RTL at P = 8 matched the model
within 0.009 symbols on six noiseless bursts.

The RTL estimator alone was also run at P = 8 on synthetic bursts (RRC
roll-off 0.5, QPSK, random unitary polarization, no dispersion). Each row
below covers 200 clock phases spread evenly over one symbol, at each of the
DGD values 0, 0.25, 0.4 and 0.5 symbol, with the error of DGD 0.5 taken
modulo half a symbol. No burst received the phase half a symbol off.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Bursts
     - Error rms (symbols)
     - Largest error (symbols)
   * - noiseless
     - 800
     - 0.0059 to 0.0074
     - 0.024
   * - 20 dB
     - 1600
     - 0.0066 to 0.0083
     - 0.030
   * - 7 dB
     - 800
     - 0.0138 to 0.0175
     - 0.054

First-order PMD estimate
~~~~~~~~~~~~~~~~~~~~~~~~

The unit estimates the first-order PMD vector Omega = tau_d p of each burst
from the same line matrix, for the seed and the half-symbol trial. Here tau_d
is the DGD, and p is the output Stokes vector of the slow principal state in
the convention of the Stokes estimator (s1 = abs(x)^2 - abs(y)^2,
s2 = 2 Re(x conj(y)), s3 = -2 Im(x conj(y))). The fast principal state is -p.

With L = R + j Q split into its in-phase part R and its quadrature part Q,
the Stokes components of the line are

  C0 = (Rxx + Ryy) + j (Qxx + Qyy),
  C1 = (Rxx - Ryy) + j (Qxx - Qyy),
  C2 = 2 Re(Rxy) + j 2 Re(Qxy),
  C3 = -2 Im(Rxy) - j 2 Im(Qxy),

with Rxy = sum_k (-1)^k x_k conj(y_k) and Qxy = sum_k (-1)^k x_k
conj(y_(k+1)). Without PDL, L = c exp(j psi) (cos(theta) I + j sin(theta)
(p . sigma)) in expectation, with psi = 2 pi tau, theta = pi tau_d / T and c
real. A principal state delayed by tau_d / 2 carries its line at psi + theta,
so p points to the slow state. Rotated by the clock phase,

  C0' = Re(C0 exp(-j psi)) = 2 c cos(theta),
  v   = Im(C exp(-j psi))  = 2 c sin(theta) p,

so tan(theta) = abs(v) / abs(C0'), and p = v / abs(v). The rotation uses the
phase delivered on ``acq.clk_phase``, which is the reading at equalizer
shift 0. The other half, psi + pi, changes the sign of v and keeps abs(C0'),
so it gives the same tau_d with -p, the reading of the shifted trial
position. Because abs(C0') is used, tau_d lies in [0, T/2] on either half.
A clock-phase error delta scales C0' and v alike by cos(delta) and leaves
the ratio unchanged.

The reference model's channel delays its first principal state by DGD / 2,
so the estimate follows the Stokes vector of that state at the receiver.

All values below are integers. The line components are formed from the 16-bit
normalized entries that feed the determinant (after the shift and the
saturation), in 17 bits, and enter the CORDIC multiplied by 2^7. The passes
run through the determinant CORDIC of the clock estimate, which has four
stages of two iterations. Its first three stages serve the clock phase as
described above. Values in the CORDIC are 30 bits wide. The determinant
enters it in te + 8 (te + 7 at P = 8), and the PMD passes enter it from
tc + 2 to tc + 25, where tc is the cycle of ``acq.clk_valid``. The next
start comes at least 39 cycles later, so the two never meet.

Iteration i (i = 0 to 7) of a pass turns counter-clockwise (d = +1) when
z >= 0 in rotation mode, or when y < 0 in vectoring mode, and clockwise
(d = -1) otherwise:

  x <- x - d (y >>> i),   y <- y + d (x >>> i),   z <- z - d atan_i,

where >>> is an arithmetic shift (floor) and atan_i is 8192, 4836, 2555,
1297, 651, 326, 163 and 81 in units of 2^-16 turn. A vectoring pass starts
from z = 0, and when x < 0 it first replaces (x, y) by (~x, ~y) and starts
from z = 0x8000. A rotation pass by the 16-bit angle a is prepared in the
issue register. The quadrant q = a[15:14] + a[13] (modulo 4) turns (x, y)
exactly into (x, y), (~y, x), (~x, ~y) or (y, ~x) for q = 0 to 3, and the
pass starts from z = a[13:0] read as a signed 14-bit number. Here ~ is the
one's complement, one LSB off the negation. After eight iterations the gain
is K = 1.646744. A vectoring pass ends with z within 81 (0.45 degree) of the
angle of its input, and a rotation pass has turned its input by a within
0.45 degree. A rotation by a = 0 turns its input by exactly 73
(0.40 degree), so its x output is K x cos(0.40 degree).

The passes are listed in the following table. The cycle is that of the
issue register (t0 + 42 to t0 + 65 at P = 64, one cycle earlier at P = 8),
and a result is in the last stage register four cycles later. A line
component Ci enters as (Re Ci, Im Ci) times 2^7. Each vectoring chain needs
its inputs at equal gain, so the component that joins a chain late first
takes one or two passes with a = 0, which multiply it by K. A is 1546707,
which is 2^22 / K^2 rounded.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Mode
     - Input (x, y)
     - Angle a
     - Result kept
   * - tc + 2
     - rotation
     - C3
     - ~clk_phase
     - y: u3 = K v3
   * - tc + 3
     - rotation
     - C1
     - ~clk_phase
     - y: u1 = K v1
   * - tc + 4
     - rotation
     - C2
     - ~clk_phase
     - y: u2 = K v2
   * - tc + 5
     - rotation
     - C0
     - ~clk_phase
     - x: w1 = K C0'
   * - tc + 7
     - rotation
     - (u3, 0)
     - 0
     - x: u3' = K^2 v3
   * - tc + 9
     - vectoring
     - (u1, u2)
     -
     - x: r12, z: phi
   * - tc + 10
     - rotation
     - (w1, 0)
     - 0
     - x: w2 = K^2 C0'
   * - tc + 14
     - vectoring
     - (r12, u3')
     -
     - x: r = K^3 abs(v), z: chi
   * - tc + 15
     - rotation
     - (w2, 0)
     - 0
     - x: w3 = K^3 C0'
   * - tc + 19
     - rotation
     - (A, 0)
     - chi
     - x: g1, y: g2
   * - tc + 20
     - vectoring
     - (abs(w3), r)
     -
     - z: theta
   * - tc + 24
     - rotation
     - (g1, 0)
     - phi
     - x: e1, y: e2
   * - tc + 25
     - rotation
     - (g2, 0)
     - 0
     - x: e3

The angle ~clk_phase is -psi one LSB off. abs(w3) is w3, or ~w3 when w3 < 0.
The results are registered in tc + 29:

  pmd_tau = min(128, max(0, (theta + 64) >>> 7)),
  pmd_pi  = (ei + 128) >>> 8 for i = 1 to 3,

with theta read as a signed 16-bit angle. pmd_tau is the DGD in units of
2^-8 symbol and the index of the seed's filter table. p is a unit vector
with 1.0 = 16384 and is not saturated, because A K^2 is 2^22.

The estimate falls back to Omega = 0 (``pmd_tau`` = 0, p = (16384, 0, 0),
``pmd_weak`` set) when the clock line of the same burst is weak
(``clk_weak``, rho < ``clk_line_min`` / 2^16). In expectation
sqrt(abs(Z)) = sqrt(C0'^2 + abs(v)^2), so rho measures the trace line and
the vector line together, and noise moves theta and the rotation by about
the same angle as it moves the clock phase. One threshold therefore serves
both. The sequencer also keeps Omega = 0 for a burst whose clock phase fell
back to its ONU context or was never judged, and for a burst whose
context receives no ``pmd_valid`` of its own. A context holds Omega = 0 from
its allocation until its own estimate arrives.

The steps are listed with their cycles in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - te + 6 (te + 5 at P = 8)
     - C0 to C3 registered from the normalized entries and held
   * - tc
     - ``clk_phase``, ``clk_weak`` and ``clk_ctx`` held, count of cycles
       since ``acq.start`` taken
   * - tc + 2 to tc + 5
     - rotations of C3, C1, C2 and C0 by -psi
   * - tc + 7 to tc + 20
     - gain passes, vectoring of v, rotation of A by chi, vectoring for theta
   * - tc + 24 and tc + 25
     - rotations that form p
   * - tc + 29
     - rounding and fallback, result registers
   * - t0 + 70
     - ``acq.pmd_valid`` with ``pmd_ctx``, ``pmd_tau``, ``pmd_p1`` to
       ``pmd_p3`` and ``pmd_weak`` (``T_PMD_DONE``)

The result signals on ``acq`` are listed in the following table. They are
valid only with ``pmd_valid``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Content
   * - ``pmd_valid``
     - 1
     - one-cycle pulse at t0 + 70
   * - ``pmd_ctx``
     - 1
     - context of the burst, ``clk_ctx`` of the clock result used
   * - ``pmd_tau``
     - 8
     - DGD, unsigned, LSB 2^-8 symbol, 0 to 128
   * - ``pmd_p1`` to ``pmd_p3``
     - 16 each
     - slow principal state, signed, 1.0 = 16384
   * - ``pmd_weak``
     - 1
     - Omega = 0 given because the line is weak

An estimate starts with each clock result and runs to its end whatever
starts follow, so a burst that starts below legal spacing still gets its
own estimate. tc lies at t0 + 40 at P = 64 and at t0 + 39 at P = 8. The
count of cycles since ``acq.start``, taken at tc, places ``acq.pmd_valid``
at t0 + 70 at both sizes, so at P = 8 the result registers are one cycle
ahead of the pulse. A new clock result would restart the estimate, but it
needs two starts less than 39 cycles apart. A reset drops the estimate in
progress, and no ``pmd_valid`` follows it.

Two known errors remain besides noise. The CORDIC angles (0.45 degree each)
and the rounding leave up to 1.2 LSB of ``pmd_tau`` (0.005 symbol) and about
0.02 in each component of p. The quadrature weight is taken as 1, as for the
clock phase, and with the weight 1 / 1.06 of roll-off 0.5 the ratio
tan(theta) varies by up to +/-6 % with 2 psi. That moves tau_d by up to 0.01
symbol near a quarter symbol and by nothing at 0 and at half a symbol. PDL adds an in-phase part to C, which the estimate
ignores. The accuracy at the acquisition conditions, with and without PDL,
comes from the reference model of this estimator and has not been measured
yet.

Main path
~~~~~~~~~

``hov.valid`` comes with window cycle 0 on ``dly``. The gain and the clock
phase of the burst take effect from that cycle, and both are held until the
next handover. After reset the gain is 1.0 and the offset 0. A reset clears
the valid and sideband pipeline, so cycles in flight are dropped and
``out.valid`` stays low for the first 13 cycles after the reset.

The stages of the main path are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 1
     - input register, gain of the cycle chosen (trial gain, handover gain
       or burst gain)
   * - 2
     - sample times gain (U5.11), rounded and saturated to SMP_W
   * - 3
     - hold of the cycle, so that the next cycle's first samples are known
   * - 4
     - four interpolation products per output
   * - 5
     - sum, rounding and saturation to SMP_W
   * - 6 to 12
     - delay to the fixed latency
   * - 13
     - output register, which takes a replay cycle in place of the delayed
       cycle

One sample position of one real lane is the lane module
``osd_timing_farrow_lane``, which is instantiated 4 x 2P times. It holds the
input register, the gain product of stage 2 and stages 4 and 5 for output m.
The gain choice, the hold of stage 3 and the window stay in
``osd_timing_farrow``, and every lane receives its nine window samples. The
weights, the tap select and the gain of the cycle are registered once for
every 16 lanes, so that no register drives all 8P lanes.

Output m of a cycle is the gained input interpolated at position m + o, where
the offset o is a fixed-point number of samples with 16 fractional bits. At a
handover o is set to 2 tau, which puts the symbol centres on the even outputs.
The integer part of o selects the base sample and its fraction sets the
cubic Lagrange weights, which are common to every lane and output of a cycle.
The polynomial of the Farrow structure is therefore evaluated once per cycle,
three cycles ahead of the products. The window reaches three samples back
and five ahead, which covers integer parts of o from -2 to 3.

The phase loaded at a handover, and the one on ``trial.clk_phase``, is the
unit's own estimate plus the group-delay step that the sequencer adds when
the ONU context holds a valid offset (burst sequencer, 7.2.2). The PMD
estimate is taken on the unit's own phase without that step.

The clock phase is a 16-bit fraction of a symbol, so o = 2 tau lies in
[0, 2) at every handover. A phase of exactly one symbol is the code 0 and
gives o = 0. Tracking keeps o within half a sample of the value loaded at
the handover, so o stays in [-0.5, 2.5) samples and the integer part in
-1 to 2. The ONU clock is locked to the OLT clock, so tracking only refines
the phase. Each even output therefore holds the same symbol of the burst for
the whole burst, and the symbol-to-lane mapping and the latency of section
8.3 of the interface specification do not change inside a burst. A wider
range would let o move by a symbol (two samples) and shift the numbering
while the burst runs.

For noiseless RRC 0.5 samples at two samples per symbol the cubic weights
leave an interpolation error of 4 to 7 percent rms of the signal at
fractional offsets, and none at whole-sample offsets. The figure was measured
on the RTL at P = 8 against an ideal band-limited shift.

Half-symbol trial
~~~~~~~~~~~~~~~~~

The sequencer places the two snapshot cycles of a burst on ``dly`` at
t0 + 137 and t0 + 138 with ``sb.trial`` set, and the burst's gain and clock
phase on ``trial.gain`` and ``trial.clk_phase``. The timing unit interpolates
them like any other cycle, with that gain and with o = 2 tau of that phase.
The tracking offset, the burst gain and the tracking loop are not changed,
and the two cycles enter the tracker as guard cycles. The window of the
interpolator reaches into the cycles before and after the snapshot, so the
first output sample of snapshot 0 and the last four of snapshot 1 are formed
partly from guard samples.

The two cycles leave ``out`` at t0 + 150 and t0 + 151 as the first half of
the replay, with ``sb.shift`` = 0, and are copied into the hold register as
they leave. In the next two cycles the held cycles leave again with
``sb.shift`` = h, so the replay needs no pulse from another unit. The hold
register keeps both output cycles of all four lanes, 2 x 4 x 2P samples of
SMP_W bits (12,288 bits at P = 64 and 1,536 bits at P = 8), and the sign of
the second shift.

.. list-table::
   :header-rows: 1

   * - Cycle on ``out``
     - Content
     - ``sb.cycle``
     - ``sb.shift``
   * - t0 + 150
     - snapshot 0, interpolated
     - 0
     - 0
   * - t0 + 151
     - snapshot 1, interpolated
     - 1
     - 0
   * - t0 + 152
     - snapshot 0, held
     - 0
     - h
   * - t0 + 153
     - snapshot 1, held
     - 1
     - h

Here h = +1 when o < 1 sample (clock phase below 0x8000) and h = -1
otherwise. Replay cycles have ``valid`` high, ``sb.trial`` set and every other
sideband field zero. The held cycles take the place of the cycles that left
the delay line at t0 + 139 and t0 + 140, which are guard cycles at legal
spacing because the previous window has left the delay line by t0 + 135 and
the burst's own window starts at t0 + 158 or later. The second half starts
only when snapshot 1 follows snapshot 0 directly on ``out``. A reset empties
the hold register and ends a replay in progress.

Slow tracking
~~~~~~~~~~~~~

A Gardner detector runs on the interpolator output. For symbols m = g P / NG
of a cycle (NG = min(P, 16), g = 0 to NG - 1) and all four real lanes it forms
y(2m + 1) (y(2m + 2) - y(2m)), and the sum e over the 4 NG terms is positive
when the outputs sit late. The offset moves by -mean(e) 2^-clk_track_shift
samples per cycle, with mean(e) in units of SMP 1.0 squared, and it is
clamped to half a sample around the handover offset. A value counts
only when ``clk_track_enable`` is set, its cycle lies inside a burst window,
and it belongs to the burst in the interpolator. The last test uses a tag
that toggles at every handover, so values in flight at a handover are
dropped. The loop delay is 7 cycles at P = 64, and shifts below 4 are not
recommended. The loop was compiled and run but its convergence has not been
measured.

Each of the 4 NG terms is formed by an instance of the lane module
``osd_timing_ted_lane``. At P = 8 the last symbol of a cycle takes
y(2m + 2) from output 0 of the next cycle, and its instance uses that sample
without the register that the other instances place on it.

Registers
~~~~~~~~~

The unit reads the registers below.

.. list-table::
   :header-rows: 1

   * - Register field
     - Use
   * - ``TIM_CFG.clk_line_min``
     - weak-line threshold on rho, U0.16, for the clock phase and the PMD
       estimate
   * - ``TIM_CFG.clk_track_shift``
     - tracking step 2^-clk_track_shift
   * - ``CTRL.clk_track_enable``
     - tracking on inside burst windows
