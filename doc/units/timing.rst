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
takes the determinant divided by 32 in 30 bits. The second iteration of each
CORDIC stage adds in both directions and lets the sign of the first iteration
select, so that the two carry chains overlap. One estimate runs at a time,
and a new ``acq.start`` restarts it.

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

Output m of a cycle is the gained input interpolated at position m + o, where
the offset o is a fixed-point number of samples with 16 fractional bits. At a
handover o is set to 2 tau, which puts the symbol centres on the even outputs.
The integer part of o selects the base sample and its fraction sets the
cubic Lagrange weights, which are common to every lane and output of a cycle.
The polynomial of the Farrow structure is therefore evaluated once per cycle,
three cycles ahead of the products. The window reaches three samples back
and five ahead, which covers integer parts of o from -2 to 3.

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

Registers
~~~~~~~~~

The unit reads the registers below.

.. list-table::
   :header-rows: 1

   * - Register field
     - Use
   * - ``TIM_CFG.clk_line_min``
     - weak-line threshold on rho, U0.16
   * - ``TIM_CFG.clk_track_shift``
     - tracking step 2^-clk_track_shift
   * - ``CTRL.clk_track_enable``
     - tracking on inside burst windows
