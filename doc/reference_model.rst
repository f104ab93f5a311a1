=========================================
Ostuni-DSP Reference Model
=========================================

1. Design
=========

The reference model is written in C from the Interface and Register
Specification and the Receiver Microarchitecture, without reference to the
RTL. It has three parts. The burst generator draws each burst through a
channel and an 8-bit ADC, cycle by cycle, for the top-level testbench. A
double-precision receiver of the architecture predicts whether a burst locks
and gives its estimates. A statistics program runs the receiver on many bursts
to measure the acquisition target at a size the RTL simulation cannot reach.

The sources are in ``dv/model``. ``model.mk`` builds them into
``build/model/libosd_model.a``, which a Verilator testbench links together
with the imports of ``osd_model_dpi.svh``. Every random draw is keyed on the
model seed, the burst seed and the burst handle, so a run repeats exactly
and does not depend on the order of the calls or on the thread count.

2. Burst generator
==================

2.1 Symbols
-----------

Bursts follow section 5 of the Interface and Register Specification. The
preamble and pilot symbols come from the four LFSRs of the polynomial
x^15 + x^14 + 1 with their seeds, the payload symbols from a xoshiro256**
generator seeded with the burst seed, and pilot m replaces payload symbol
64 m. DP-16QAM payload uses Gray mapping per axis, b0 and b2 on the real
axis and b1 and b3 on the imaginary axis, at unit mean power. This mapping
is the model's own, because the specification does not yet define it.

Two degenerate modes replace every symbol of the burst. Mode 1 (line) keeps
b0 of each symbol and sets b1 = b0, so both polarizations carry independent
streams on one diagonal and the Stokes cloud is a line. Mode 2 (point) sends
(1 + j) / sqrt(2) on both polarizations in every symbol. The payload bits
returned by ``osd_model_bit`` are the transmitted ones in every mode.

2.2 Channel
-----------

The static part of the channel is one 2 x 2 transfer matrix per frequency
bin of a radix-2 FFT over the whole burst at two samples per symbol. Because
the roll-off is 0.5 and the offset is at most 0.08 of the symbol rate, the
signal stays inside the sample band and no oversampling is needed. The
steps are applied in the order of the following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Model
   * - Pulse
     - root-raised cosine, roll-off 0.5, unit energy, symbol 0 centred at
       ``start_sample + frac``
   * - Dispersion
     - exp(j pi lambda^2 D L f^2 / c), lambda = 1550 nm, D L in ps/nm
   * - DGD
     - delays of +/- DGD / 2 between two principal states, random unless set
   * - PDL
     - gains sqrt(2 / (1 + r^2)) and r sqrt(2 / (1 + r^2)), r = 10^(-PDL/20),
       along a random axis
   * - Jones matrix
     - Haar-random SU(2) times a random common phase, or
       [[a, b], [-conj(b), conj(a)]] when set
   * - Rotation
     - exp(-j w t / 2 n.sigma) about a random axis n, w in rad/s on the
       Poincare sphere
   * - Carrier
     - offset, random start phase and Wiener phase noise of variance
       2 pi dv T per symbol, common to both polarizations
   * - Level
     - signal RMS 16 LSB per lane at 0 dB, scaled by ``power_db`` and the
       optional step
   * - ASE
     - white complex Gaussian noise, 2 / (Es/N0) of the signal power per
       sample, present only while the burst is on
   * - Skew
     - fractional delay of each real lane signal
   * - Floor
     - white Gaussian noise per lane, 1.0 LSB RMS unless set, always present
   * - ADC
     - clip to +/-127 and round

The nominal level of 16 LSB was chosen so that a burst at +7.5 dB clips
about 0.3% of its samples, while one at -7.5 dB still sits 28 dB above the
quantization noise. The 24 LSB level first tried clipped about 4% of the
samples at +7.5 dB, which moved the Stokes normal by tens of degrees because
the second moments are dominated by the largest samples. At 16 LSB the
sub-block power of a burst at -7.5 dB is near 65,000, so the testbench must
program ``DET_ON`` to 0x4000 and ``DET_OFF`` to 0x2000 instead of their reset
values.

3. DPI-C interface
==================

The functions of ``osd_model_dpi.svh`` are listed in the following table.
Handles count from zero in the order of ``osd_model_add_burst``. Channel
options given after a burst has been drawn are ignored with a warning.

.. list-table::
   :header-rows: 1

   * - Function
     - Behaviour
   * - ``osd_model_init(p, seed)``
     - drops every burst, sets P (1 to 64) and the model seed, floor 1.0 LSB
   * - ``osd_model_set_floor(rms)``
     - floor RMS per lane for every later cycle and burst
   * - ``osd_model_add_burst(...)``
     - registers a burst and returns its handle, nothing is drawn yet
   * - ``osd_model_set_jones``, ``set_mode``, ``truncate``, ``set_step``,
       ``set_rotation``
     - channel options of one burst (2.2), truncation in transmitted symbols
   * - ``osd_model_adc(t, xi, xq, yi, yq)``
     - 2P samples of cycle t per lane, sample k in bits [8k+7:8k], the rest
       zero, t never decreasing
   * - ``osd_model_bit(h, pol, n, b)``
     - transmitted bit b of payload symbol n, pilots included
   * - ``osd_model_true(h, what)``
     - truth value of section 4
   * - ``osd_model_precomp(cd, k, part)``
     - PRECOMP code of section 5 for the P given to ``osd_model_init``
   * - ``osd_model_predict_lock(h)``
     - 1 when the receiver of section 6 acquires the burst alone
   * - ``osd_model_set_skew(lane, samples)``
     - delay of lane XI, XQ, YI or YQ (0 to 3) for later bursts, which a
       DESKEW value of the same number of samples removes, an addition
   * - ``osd_model_set_psp(h, s1, s2, s3)``
     - Stokes vector, in the transmitter frame, of the principal state that
       is delayed by DGD / 2, an addition (s1 = 0 gives an even split)
   * - ``osd_model_estimate(h, what)``
     - estimate of the double-precision receiver, codes 0 to 5 as in
       section 4, 6 eigenvalue ratio, 7 weak clock line, 8 placed start in
       symbols, an addition

4. Truth values
===============

The codes of ``osd_model_true`` are given in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - Value
   * - 0
     - offset in turns per symbol, ``freq_hz`` / (400 MHz x P)
   * - 1
     - burst gain as a real U5.11 code for ``AGC_TARGET`` 512, that is
       512 x 2048 / (4 sqrt(Pp)) with Pp the mean complex power per
       polarization in ADC LSB^2 of signal, ASE, floor and rounding
   * - 2
     - clock phase tau in turns, the fraction of (start_sample + frac) / 2
   * - 3 to 5
     - unit Stokes vector (s1, s2, s3) of transmitted X at the receiver at
       zero frequency, s1 = abs(x)^2 - abs(y)^2, s2 = 2 Re(x conj(y)),
       s3 = -2 Im(x conj(y)), rotated to preamble symbol 9P under rotation
       (the Stokes unit's hemisphere choice can return the opposite sign)
   * - 6
     - PDL in dB
   * - 7
     - DGD in symbols
   * - 8
     - start symbol time (start_sample + frac) / 2

5. Pre-compensation taps
========================

The nine taps h[k] fit the target response H(f) = G(f) exp(-j pi lambda^2
D L f^2 / c), the root-raised-cosine matched filter times the inverse
dispersion, with the tap response sum h[k] exp(-j pi f (k - 4)) for f in
symbol-rate units. The fit is least squares over the sample band, weighted
by G(f)^2 + 0.001 so that the signal band dominates. The taps are then
scaled so that the main cursor of pulse, dispersion and taps is exactly one,
which gives unit symbol power at the equalizer output for a signal RMS of
1.0 per polarization, and rounded to 1.0 = 8192. The residual ISI is
-56 dB without dispersion and -38 dB at 340 ps/nm for P = 64.

6. Double-precision receiver
============================

6.1 Steps
---------

The receiver follows the Receiver Microarchitecture and the unit sections
step by step, in floating point. Detection compares 16-sample sub-block
powers with ``DET_ON`` and places the start at the first of ``det_count``
consecutive sub-blocks above it. The gain is measured over t0 + 2 to t0 + 5
and rounded to its U5.11 code. The front-end section divides the total T of
the sub-block powers by 64 P, but T covers 8 P samples, so the model takes
the mean sample power as T / (8 P). Only that reading puts the AGC target at
the gain output. The clock phase is arg(Z) / (4 pi) from the line sums over
samples 0 to P - 1 of every cycle of t0 + 2 to t0 + 30, with the
adjacent-product term at weight 1 as in the timing unit, and the half symbol
is chosen by the phase of C0. The Stokes moments take every sample of
every cycle of t0 + 2 to t0 + 16. The normal is the smallest eigenvector,
negated when n1 + n3 < 0. The result is confident when lambda_mid /
lambda_max is at least ``conf_min``, lambda_max is at least ``power_min``
times mean_0^2 and lambda_min / lambda_mid is below 0xFFBE / 65536. The
seed is a = sqrt((1 + n1) / 2), b = (n2 - j n3) / sqrt(2 (1 + n1)), or the
identity when not confident.

The main path then runs cycle by cycle over the window of L + 1 + ceil(34 / P)
cycles. Cubic Lagrange interpolation stands in for the Farrow. The butterfly
starts from the seed times the PRECOMP codes. Block CMA, with 1 - abs(y)^2
clamped at -2, runs on the gradient lanes over window cycles 0 to 31 and
decision-directed LMS from window cycle 32, each with the mean over the
lanes and the loop delays of 6.2. The fourth-power estimate sums lags 1, 2,
4, 8 and 16 over window cycles 1 to 8 and unwraps each lag against the
previous one. Frame sync correlates the differential products of positions
c + 19 to 20P - 1 with the preamble over q0 = c - 18 to c + 18 in both
orders. The NCO applies the estimate from
window cycle 24, whose lane 0 has phase zero. Viterbi-Viterbi runs per output
on sub-blocks of four symbols with a window of +/-``vv_half`` sub-blocks, and
the unwrapped phase steps by at most 1/8 turn. The quadrant and the noise
estimate come from window cycles 24 to 27, pilots correct slips after
``slip_pilots`` agreeing pilots, and the residual frequency returns to the
NCO with the gain 2^-(``freq_fb_shift`` + ``freq_track_shift``) per cycle.
Pilot corrections of the polarization order are not modelled.

6.2 Settings
------------

The receiver uses the register reset values of the specification, except
for the settings in the following table. The last three rows hold the reset
values that section 7.2 recommends.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``DET_ON``
     - 0x4000
     - model level (2.2)
   * - Context clock phase
     - true tau
     - stands for a previous burst of the same ONU
   * - CMA and DD loop delays
     - 20 and 50 cycles
     - equalizer (9), NCO (5), carrier error (25) and tap update (11)
   * - ``conf_min``, ``power_min``
     - 0xC800, 0x6000
     - reset values of the Stokes unit section, which the register map does
       not carry yet
   * - ``cma_shift``
     - 7, a CMA step of 2^-5 per cycle
     - recommended (7.2)
   * - ``slip_pilots``
     - 4
     - recommended (7.2)
   * - ``freq_fb_shift``, ``freq_track_shift``
     - 0 and 5, 2^-5 of the residual per cycle after 25 cycles
     - recommended (7.2)

6.3 Acquisition criterion
-------------------------

A burst counts as acquired when it is detected, frame sync finds the true
first symbol, the noise estimate is at most 1.0 (the carrier's lock
condition), no 64-symbol payload block of either polarization has more
than half of its symbols wrong, no pilot correction took place and the
payload BER is below 0.1. A corrected slip therefore counts against the
burst, as the acquisition target asks for lock with no cycle slip.
``osd_model_predict_lock`` returns this result for the burst on its own.

7. Targets and results
======================

The make targets of the model are listed in the following table. Each one
runs from the repository root through ``model.mk`` and exits nonzero on a
FAIL line.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
   * - ``model-selftest``
     - checks of sequences, mapping, modes, Jones, PDL and principal-state
       matrices, sphere uniformity, power, ASE, gain truth, step,
       truncation, skew, PRECOMP taps, DPI packing and a clean burst through
       the receiver, ending with "N passed, M failed"
   * - ``model-stats``
     - 20,000 DP-QPSK bursts of 128 cycles at Es/N0 7 dB, uniform random
       polarization, DGD uniform up to half a symbol between random
       principal states, +/-2 GHz, 15 dB power spread, 340 ps/nm, 500 kHz,
       with each lost burst counted at the step that failed, ending with a
       PASS or FAIL line against 99%
   * - ``model-dgd``
     - 1,000 bursts at half a symbol of DGD with an even principal-state
       split, otherwise as ``model-stats``

``dv/model/osd_ber_theory.py`` gives the QPSK BER in AWGN
(0.5 erfc(sqrt(Es/N0 / 2)) per bit), the Es/N0 at BER 1e-3 (9.80 dB) and the
penalty of a measured curve at 1e-3 against the 0.6 dB limit.

``model-stats`` took 502 s of wall time with ``MODEL_THREADS=4`` on a shared
machine of 8 cores. The results measured at P = 64 with the settings of 6.2
are given in the following table. The last two rows were run as
``osd_stats -n 1000 -j 4 -s 11`` with ``-d 0`` (no DGD) and with ``-T``
(seed from the true normal).

.. list-table::
   :header-rows: 1

   * - Run
     - Acquired
     - Frequency error rms, 99%, 99.9%
     - Lag unwrap failures
     - Normal error rms, 99%
   * - ``model-stats``, all bursts
     - 16,619 of 20,000 (83.1%)
     - 488, 3,173, 4,963 MHz
     - 1,098
     - 11.2, 30.3 degrees
   * - ``model-stats``, worst DGD decile
     - 635 of 2,000 (31.8%)
     - 1,244, 4,480, 6,823 MHz
     - 676
     - 18.0, 55.7 degrees
   * - ``model-dgd``
     - 128 of 1,000 (12.8%)
     - 2,046, 5,720, 6,573 MHz
     - 668
     - 24.9, 76.3 degrees
   * - 1,000 bursts without DGD
     - 986 of 1,000 (98.6%)
     - 13, 37, 60 MHz
     - 0
     - 7.8, 17.1 degrees
   * - 1,000 bursts, true normal
     - 857 of 1,000 (85.7%)
     - 437, 2,866, 4,086 MHz
     - 36
     - 0.0, 0.0 degrees

7.1 Findings
------------

The model misses the acquisition target, and most of the losses that remain
come with DGD. Without DGD, 98.6% of the bursts are acquired, and the
frequency error is 13 MHz rms. With the true normal in place of the Stokes
estimate the rate rises only from 83.2% to 85.7%, so the normal is no longer
the main limit. Near half a symbol of DGD the seed-only equalizer output
keeps the crosstalk of the principal states, which drives the lag-unwrap
failures of the fourth-power estimate and leaves the equalizer short of
convergence when the payload starts. With dispersion the clock line also
picks the wrong half symbol in some bursts. Of the 168 bursts lost at the
recommended values in 7.2, 30 have a clock phase error above a quarter
symbol, and in a run of 300 bursts 46 of the 63 lost had a DGD above 0.35
symbol.

The confidence rule of the Stokes unit section accepts every lens of
``model-stats`` but one in 2,000. At Es/N0 7 dB its ``conf_min`` makes no
difference between 0 and the reset value 0xC800. The rule it replaced
(lambda_min / lambda_mid below ``conf_min``) could not separate a lens from
a line, because noise and dispersion lift lambda_min towards lambda_mid in
both. The new rule and the window of every live-bus sample, which halves
the normal error, together raised the rate at the register reset values
from 52.9% to 62.5% (1,000 bursts, seed 11).

Pilot corrections at ``slip_pilots`` = 2 are triggered by noise. At Es/N0
7 dB a few percent of the pilot decisions fall in a neighbouring quadrant,
so two consecutive pilots off by the same quarter turn are common, and each
such correction creates a slip. Four agreeing pilots cut the bursts lost to
corrections from 309 to 174 of 1,000 at otherwise reset values.

At ``freq_fb_shift`` = ``freq_track_shift`` = 10 the residual-frequency loop
moves the NCO by 2^-20 of the residual per cycle and does nothing within a
burst. Viterbi-Viterbi over +/-8 sub-blocks then sees the full error of the
estimate, tens of MHz in many bursts. At 0 and 5 the gain is 2^-5 per cycle,
which against the loop delay of 25 cycles keeps a stability margin of about
2 and removes the residual with a time constant of 32 cycles.

7.2 Register settings
---------------------

The settings below were swept with ``osd_stats -n 1000 -j 4 -s 11`` and the
options ``-S``, ``-A``, ``-B``, ``-V``, ``-H``, ``-R``, ``-C`` and ``-O``.
Each row
changes the listed setting from the reset values or from the recommended
values (``slip_pilots`` 4, ``cma_shift`` 7, ``freq_fb_shift`` 0,
``freq_track_shift`` 5, the other reset values unchanged). Shifts are given
as ``freq_fb_shift`` and ``freq_track_shift``. A lost burst is counted at
the first step that failed, in the order of the columns. The frequency
estimate is taken before any of these settings acts, so its error only
changes with the Stokes seed and the placed start. One run of 1,000 bursts has a standard
deviation of about 1.2 points.

.. list-table::
   :header-rows: 1

   * - Setting
     - Acquired
     - Frequency error rms, 99.9 %
     - Lost at frequency unwrap
     - Lost at frame sync
     - Lost to slips
     - Lost to errors
   * - reset values (``slip_pilots`` 2, ``cma_shift`` 8, shifts 10 and 10)
     - 62.5 %
     - 600, 6323 MHz
     - 58
     - 7
     - 309
     - 1
   * - reset values, ``slip_pilots`` 4
     - 75.9 %
     - 600, 6323 MHz
     - 58
     - 7
     - 174
     - 2
   * - reset values, ``cma_shift`` 7
     - 66.7 %
     - 600, 6323 MHz
     - 58
     - 7
     - 268
     - 0
   * - reset values, shifts 0 and 5
     - 65.0 %
     - 600, 6323 MHz
     - 58
     - 7
     - 285
     - 0
   * - recommended
     - 83.2 %
     - 600, 6323 MHz
     - 58
     - 7
     - 101
     - 2
   * - recommended, ``slip_pilots`` 3
     - 82.7 %
     - 600, 6323 MHz
     - 58
     - 7
     - 107
     - 1
   * - recommended, ``slip_pilots`` 7
     - 83.2 %
     - 600, 6323 MHz
     - 58
     - 7
     - 99
     - 4
   * - recommended, ``cma_shift`` 8
     - 79.3 %
     - 600, 6323 MHz
     - 58
     - 7
     - 142
     - 0
   * - recommended, ``dd_shift`` 10
     - 83.1 %
     - 600, 6323 MHz
     - 58
     - 7
     - 102
     - 2
   * - recommended, ``vv_half`` 6
     - 79.2 %
     - 600, 6323 MHz
     - 58
     - 7
     - 142
     - 1
   * - recommended, ``vv_half`` 10
     - 82.0 %
     - 600, 6323 MHz
     - 58
     - 7
     - 113
     - 2
   * - recommended, ``vv_half`` 12
     - 80.6 %
     - 600, 6323 MHz
     - 58
     - 7
     - 129
     - 0
   * - recommended, shifts 0 and 4
     - 81.3 %
     - 600, 6323 MHz
     - 58
     - 7
     - 120
     - 2
   * - recommended, shifts 0 and 6
     - 82.5 %
     - 600, 6323 MHz
     - 58
     - 7
     - 108
     - 2
   * - recommended, ``conf_min`` 0
     - 83.2 %
     - 600, 6323 MHz
     - 58
     - 7
     - 101
     - 2
   * - recommended, ``DET_ON`` 0x10000
     - 82.2 %
     - 554, 4900 MHz
     - 59
     - 18
     - 99
     - 2

Two runs of 2,000 bursts with seed 21 confirm the choice: 63.2% at the
reset values, 82.2% at the recommended values and 81.8% with
``slip_pilots`` 3. The recommended values are therefore ``slip_pilots`` 4,
``cma_shift`` 7 (the least stable value of the tap update section),
``freq_fb_shift`` 0 and ``freq_track_shift`` 5, with ``dd_shift`` 9,
``vv_half`` 8, ``conf_min`` 0xC800 and ``power_min`` 0x6000 unchanged.
``DET_ON`` at its reset value places 28% of the bursts at -7.5 dB more than
16 symbols late at the model level. ``DET_ON`` of 0x2000 or 0x4000 misses
none of 2,000 bursts at -7.5 dB to +7.5 dB, places all of them within 12
symbols and gives no start in 40 idle cycles before each of them.

8. Limitations
==============

The receiver is floating point throughout and does not model DC removal,
IQ orthogonalization, slow clock tracking, loss detection against
``DET_OFF``, singularity or divergence recovery, payload Stokes re-seeding,
pilot corrections of the polarization order, the 16QAM paths, LLR scaling
or the monitor. Its detector measures the sub-block power after the skew
correction, where the front end takes it before. It runs one burst at a time, so
``osd_model_predict_lock`` ignores neighbouring bursts. Rotation and power
steps are generated, but the statistics do not use them.
