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
64 m. A DP-16QAM burst (``fmt`` = 1) carries 16QAM on its payload data
symbols only, with the mapping of section 5.1 of the Interface and Register
Specification, ((1 - 2 b0)(1 + 2 b2) + j (1 - 2 b1)(1 + 2 b3)) / sqrt(10).
Its preamble and pilots are the QPSK symbols of a DP-QPSK burst. A data
symbol has four payload bits and a pilot two, and ``osd_model_bit`` returns
0 for bits 2 and 3 of pilots and of DP-QPSK symbols.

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
sub-block power of a burst at -7.5 dB is near 65,000, and that of a burst at
-12 dB near 17,700 over an idle floor near 1,100. The register reset values
``DET_ON`` = 0x2000 and ``DET_OFF`` = 0x1000 place every start of a -12 dB
burst within about 6 symbols, which the 20 dB power step between bursts
needs.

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
     - registers a burst and returns its handle, nothing is drawn yet,
       ``fmt`` 1 gives a DP-16QAM payload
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
   * - ``osd_model_set_dc(lane, lsb)``
     - DC offset of lane XI, XQ, YI or YQ (0 to 3) in ADC LSB from the next
       cycle drawn, added ahead of clipping and rounding, cleared by
       ``osd_model_init``. Predictions leave it out, an addition
   * - ``osd_model_set_psp(h, s1, s2, s3)``
     - Stokes vector, in the transmitter frame, of the principal state that
       is delayed by DGD / 2, an addition (s1 = 0 gives an even split)
   * - ``osd_model_estimate(h, what)``
     - estimate of the double-precision receiver, codes 0 to 5 as in
       section 4, 6 eigenvalue ratio, 7 weak clock line, 8 placed start in
       symbols, 9 half-symbol shift of the trial in samples (-1, 0 or +1),
       10 payload bit errors, 11 payload bits counted, 12 effective SNR in
       dB (7.7), 13 ``pmd_tau``, 14 to 16 ``pmd_p1`` to ``pmd_p3``, 17
       ``pmd_weak`` of the timing unit (6.1), an addition
   * - ``osd_model_set_qam_cfg(word)``
     - ``QAM_CFG`` of the receiver for later predictions, reset value
       after ``osd_model_init``, an addition
   * - ``osd_model_pmd_table(entry, what)``
     - a[0], a[1], a[2], d[1] or d[2] (``what`` 0 to 4) of entry 0 to 128
       of the PMD filter table of the tap update section, an addition
   * - ``osd_model_pmd_tap(a_re, a_im, b_re, b_im, confident, pmd_tau, p1,
       p2, p3, pmd_weak, cd, minus, f, k, part)``
     - tap code of the plus (``minus`` 0) or minus seed buffer that the
       seed engine builds from those fields and the PRECOMP codes of
       ``cd`` ps/nm, filter f, tap k, an addition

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
   * - 9 to 11
     - unit Stokes vector (s1, s2, s3) of the slow principal state at the
       receiver, the state delayed by DGD / 2 seen through the PDL and the
       Jones matrix, rotated to preamble symbol 16P under rotation, so that
       Omega = DGD (s1, s2, s3) in the convention of section 5.4 of the
       architecture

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
is chosen by the phase of C0. On a weak line the receiver takes the burst's
true clock phase, as from a valid context entry that holds it. An ONU
without a valid entry, which keeps its measured phase, is not modelled. The
Stokes moments take every sample of
every cycle of t0 + 2 to t0 + 16. The normal is the smallest eigenvector,
negated when n1 + n3 < 0. The result is confident when lambda_mid /
lambda_max is at least ``conf_min``, lambda_max is at least ``power_min``
times mean_0^2 and lambda_min / lambda_mid is below 0xFFBE / 65536. The
seed matrix is a = sqrt((1 + n1) / 2), b = (n2 - j n3) / sqrt(2 (1 + n1)),
or the identity when not confident.

First-order PMD follows the First-order PMD estimate of the timing unit bit
for bit. The eight line entries (Rxx, Ryy, Rxy, Qxx, Qyy, Qxy) are summed
over the samples of the clock estimate, with the quadrature cross entry
taken from the upper term x_k conj(y_(k+1)) alone. They are scaled by the
power of two that brings the power sum S below 2^14, floored and saturated
to 16 bits, and the CORDIC passes of the timing unit give ``pmd_tau`` and
``pmd_p1`` to ``pmd_p3``, or Omega = 0 (``pmd_weak``) when the clock line is
weak. The timing unit does not state the headroom of the normalization
exactly, and the model's reading moves the line entries by at most one LSB.
The seed engine and the filter table of the tap update section (7.7.2) are
also modelled bit for bit, the table computed from its definition (a
five-tap constrained least-squares fit over 401 frequencies). With the
Jones codes of M rounded from a and b, the plus seed is J^-1 with the
filter of Omega and the minus seed that of -Omega.

The half-symbol trial follows section 4.1 of the Receiver Microarchitecture.
Live cycles t0 + 4 and t0 + 5 are interpolated on their own with the burst
gain and the offset o = 2 tau, and samples outside the two cycles read as
zero. The trial taps of the seed engine, with the identity in place of M,
filter them at shift 0 (plus buffer) and at shift h (minus buffer, h = +1
when o < 1, else -1). The score of a shift is the sum of
abs(abs(y_x)^2 + abs(y_y)^2 - 2) over every lane l with l >= 3 in the first
cycle and l <= P - 5 in the second. The burst takes shift h, and the minus
seed, only when its score is strictly smaller. The chosen shift moves the
equalizer input of every window cycle and the samples of every gradient.

The main path then runs cycle by cycle over the window of L + 1 + ceil(34 / P)
cycles. Cubic Lagrange interpolation stands in for the Farrow. The butterfly
starts from the chosen seed, and output lane l of a cycle is
the sum over k of h[k] x[2 l + 4 - k + shift]. Block CMA, with 1 - abs(y)^2
clamped at -2, runs on the gradient lanes over window cycles 0 to 31 with the
step 2^(2 - ``cma_fast_shift``) below window cycle ``cma_fast_cycles`` and
2^(2 - ``cma_shift``) after it. Decision-directed LMS at 2^(3 -
``dd_shift``) runs from window cycle 32. Both take the mean over the lanes
and reach the taps after the loop delays of 6.3.

Every step of a burst is scaled by s / 256 of the tap update section, with
s = round(128 (1 + 10^(-k / 80))) and k the PDL estimate rounded to 1/8 dB
and limited to 0 to 4 dB. The estimate is 10 log10((1 + r) / (1 - r)) with r
the degree of polarization of the input samples, noise included, over every
sample of t0 + 2 to t0 + 16, the window of the seed. The CMA of window cycle
32 and later, which runs only on a DP-QPSK burst with ``dd_enable`` low,
takes (s - floor(s / 4)) / 256 instead. The model keeps the scale in floating
point and does not floor the scaled errors.

The frequency search of the frequency unit section is modelled exactly. The
fourth-power lag products of both outputs are summed per window cycle for
every lag from 1 to 16, the sums R_k of the lag set are taken over window
cycles ``T_FRQ_FIRST`` to ``T_FRQ_LAST``, and the peak of J(g) is searched on
the coarse grid and then on the fine grid around the coarse peak, with ties
to the lower index. The parameters sit in one structure
(``osd_freq_search_t``) so that they can be swept. The NCO applies the
estimate from window cycle ``T_NCO_VALID``, whose lane 0 has phase zero.

Frame sync correlates the differential products of positions c + 19 to
20 P - 1 with the preamble for each equalizer output on its own, over
q0 = c - 18 to c + 18, in both orders. The candidate is the pair of
placements, one per output and at most one symbol apart, with the largest
magnitude of the summed correlations. A tie goes to the smaller placement
of output X, then of output Y, then to the straight order. Each output
polarization then keeps its own first symbol for the quadrant, the pilots,
the payload bits and the burst end, which stands for the one-symbol delay of
the earlier polarization in carrier recovery. The decision-directed error of a symbol goes back to the
equalizer lane and row that produced it.

Viterbi-Viterbi runs per output on sub-blocks of four symbols with a window
of +/-``vv_half`` sub-blocks from window cycle ``T_NCO_VALID``, and the
unwrapped phase steps by at most 1/8 turn. The quadrant and the noise
estimate come from the four cycles from ``T_NCO_VALID``, counting only
preamble positions, pilots correct slips after ``slip_pilots`` agreeing
pilots, and the residual frequency returns to the NCO from the following
cycle with the gain 2^-(``freq_fb_shift`` + ``freq_track_shift``) per cycle.
Pilot corrections of the polarization order are not modelled.

6.2 DP-16QAM payload
--------------------

A DP-16QAM burst runs the same preamble steps as a DP-QPSK burst, and its
payload follows the carrier recovery and tap update sections. The receiver
takes the format from the burst, as the hardware takes it from the grant.
The switch points and steps are those of ``QAM_CFG`` and are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Window cycles
     - Rule
   * - CMA
     - 0 to 31
     - as for DP-QPSK
   * - Radius-directed LMS
     - from 32 until two cycles before the first decision-directed error
       reaches the tap update, 26 cycles after its own window cycle, because
       the first two errors take the places of the two radius-directed
       sources before them
     - e = y max(R2 - abs(y)^2, -2), R2 = 0.2, 1.0 or 1.8 for abs(y)^2
       below 0.6, below 1.4 or above, step 2^(2 - ``rde_shift``), loop
       delay of the CMA
   * - Decision-directed LMS
     - from 32 + ``rde_cycles``
     - nearest 16QAM point at data positions, nearest QPSK point elsewhere,
       step 2^(3 - ``dd16_shift``)
   * - Viterbi-Viterbi phase
     - sub-blocks before window cycle 32
     - as for DP-QPSK
   * - Blind phase search
     - sub-blocks of window cycle 32 and later
     - 16 test phases k/64 turn, window of +/-``bps_half`` sub-blocks,
       smallest k on a tie

The search metric of a symbol is the squared distance of the turned symbol to
its grid, with each component's distance limited to 255/512. A data
position (payload index n with n mod 64 not 0) uses the 16QAM levels
+/-1/sqrt(10) and +/-3/sqrt(10). Preamble and pilot positions use the QPSK
level 1/sqrt(2), because a QPSK point lies exactly on the 16QAM point
(1 + 3j)/sqrt(10) after a turn of 26.6 degrees. A search on the 16QAM grid
alone steps by about 0.075 turn over the preamble symbols still in window
cycle 32 and slips a quarter turn in nearly every burst. The search result
keeps the Viterbi-Viterbi reference (QPSK points at 45 degrees), so the
unwrapping, the quadrant, the pilot slip check and the frequency feedback
run on unchanged. Hard decisions at data positions give four bits, pilots
two, and the loss rules of 6.5 apply to both formats. With ``dd_enable``
low no decision-directed error is taken, the radius-directed error runs to
the end of a DP-16QAM burst and the CMA at ``cma_shift`` to the end of a
DP-QPSK burst. ``osd_model_set_dd_enable`` sets ``dd_enable`` for the
predictions of the testbench.

6.3 Settings
------------

The receiver uses the register reset values and the timeline of the
specification, except for the settings in the following table.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``DET_ON``
     - 0x2000
     - register reset value (2.2)
   * - Context clock phase
     - true tau
     - stands for a previous burst of the same ONU
   * - CMA and DD loop delays
     - 14 and 38 cycles
     - counted as in the tap update section, equalizer (7) and tap update
       (7) for the CMA and radius-directed errors, equalizer (7), NCO (5),
       carrier recovery to the raw phase (21) and tap update (5) for
       decision-directed errors
   * - ``conf_min``, ``power_min``
     - 0xC800, 0x6000 at P = 64, 0x999A, 0x6800 at P = 8
     - reset values of ``STK_CFG`` in each build
   * - ``cma_fast_shift``, ``cma_fast_cycles``, ``cma_shift``, ``dd_shift``
     - 6, 8, 7 and 9
     - chosen in 7.3 and kept in 7.12, reset values of ``TAP_CFG``
   * - Lag set, weights and grids
     - lags 1, 4, 7, 10, 12, 14, 15 and 16, weight 1 each, G_C = 64,
       I_C = 20, G_F = 512, J_F = 4
     - chosen in 7.2, the lag set differs from the frequency unit section
   * - ``T_FRQ_FIRST``, ``T_FRQ_LAST``, ``T_NCO_VALID``
     - 1, 7 and 28
     - frequency unit section
   * - ``QAM_CFG``
     - 0x000F0899 (``rde_shift`` 9, ``dd16_shift`` 9, ``rde_cycles`` 8,
       ``bps_half`` 15), unless set with ``osd_model_set_qam_cfg``
     - register reset value, chosen in 7.8 and 7.9

6.4 Acquisition criterion
-------------------------

A burst counts as acquired when it is detected, frame sync places each
output polarization within 0.6 + DGD / 2 symbols of the true first symbol on
the window's symbol grid, the noise estimate is at most 1.0 (the carrier's
lock condition), no 64-symbol payload block of either polarization has more
than half of its symbols wrong, no pilot correction took place and the
payload BER is below 0.1. A corrected slip therefore counts against the
burst, as the acquisition target asks for lock with no cycle slip.
``osd_model_predict_lock`` returns this result for the burst on its own.

6.5 Loss causes
---------------

Every lost burst is given one cause, the first rule of the following table
that it meets, in the order of the table. The bounds are set where an error
alone loses a burst at Es/N0 7 dB.

.. list-table::
   :header-rows: 1

   * - Cause
     - Rule
   * - detection
     - no start placed, no room for the window, or the placed start more
       than 16 symbols from the true start
   * - gain
     - burst gain more than 3 dB from the truth
   * - clock phase, half symbol
     - clock phase with the trial's shift more than 1/4 symbol from the
       true phase, waived when the DGD is above 1/4 symbol and each
       transmitted polarization has at least 80% of its power in one
       principal state, because both halves then serve
   * - normal
     - seed not confident, or normal more than 20 degrees from the truth
   * - frequency
     - frequency estimate more than 40 MHz from the truth
   * - frame sync
     - frame sync failed, or a placement outside the bound of 6.4
   * - slips
     - a pilot correction, or a bad payload block after a good one of the
       same polarization
   * - convergence
     - any other loss (bad first block, noise above 1.0 or BER above 0.1)

The switches of ``osd_stats`` put the truth in place of an estimate, so that
the share of each cause can also be measured by difference. The switches are
listed in the following table.

.. list-table::
   :header-rows: 1

   * - Option
     - Truth used
   * - ``-T``
     - normal, seed always confident
   * - ``-Q``
     - frequency, applied from ``T_NCO_VALID``
   * - ``-U``
     - clock phase including the half symbol, trial skipped, shift 0
   * - ``-X``
     - no truth, but the trial is skipped (shift 0)
   * - ``-P``
     - first-order PMD (DGD and principal state, codes 7 and 9 to 11 of
       section 4) in the seed, with the clock phase and the half symbol of
       ``-U``, the filter pair fitted in double precision (7.10)

The frequency search can be set with ``--lags``, ``--weights``,
``--coarse``, ``--fine``, ``--window`` and ``--nco``, and the CMA schedule
with ``-a`` (``cma_fast_shift``), ``-b`` (``cma_fast_cycles``), ``-A``,
``-B`` and ``-W`` (CMA loop delay, which the radius-directed error
shares). ``--dump`` writes the per-cycle lag sums
of every burst, and ``--replay`` runs the frequency search alone on such a
file, which is how the search was swept.

The options of the following table serve the floor study of 7.7, the
DP-16QAM runs and the PMD studies of 7.10 to 7.13. The study switches change
the model only and have no counterpart in the hardware.

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``-q``, ``--qam16``
     - DP-16QAM payload, 14 dB unless ``-e`` is given
   * - ``--qam-cfg``, ``--rde-shift``, ``--dd16-shift``, ``--rde-cycles``,
       ``--bps-half``
     - ``QAM_CFG`` as a word or by field, reset value unless given
   * - ``--no-round``, ``--no-clip``
     - ADC without rounding or without clipping at +/-127
   * - ``--sinc``
     - 32-point windowed sinc in place of the cubic interpolator
   * - ``--no-adapt``
     - no CMA, radius-directed or decision-directed step, taps stay at the
       seed
   * - ``--ls-bound``
     - prints the least-squares bound of 7.7, valid without offset and
       phase noise only
   * - ``--rotation``
     - polarization rotation in rad/s on the Poincare sphere, about a
       random axis per burst
   * - ``--no-dd``
     - ``dd_enable`` low, so a DP-16QAM payload keeps the radius-directed
       error and a DP-QPSK payload the CMA to its end
   * - ``--rde-fast``
     - radius-directed step and number of cycles of a fast phase from
       window cycle 32
   * - ``--cma-keep``
     - CMA error (R2 = 1.0) at the ``cma_shift`` step in place of the
       radius-directed error for the given number of payload cycles
   * - ``--rde-keep``
     - radius-directed error beside the decision-directed one to the end of
       the burst, on every cycle (1) or with the radius-directed error on
       even and the decision-directed errors on odd window cycles (2)
   * - ``--rde-delay``, ``--dd-delay``
     - loop delay of the radius-directed error, and of the
       decision-directed error
   * - ``--pmd``
     - PMD in the seed: 0 none, 1 the double-precision estimate from the
       clock lines, 2 the truth (as ``-P`` without the true half symbol), 3
       the estimate of the timing unit (default)
   * - ``--pmd-table``
     - 1 builds the seed with the filter table and the seed engine of the
       tap update section (default), 0 with the filter pair fitted in double
       precision
   * - ``--trial-score``
     - 0 scores the output power summed over both polarizations on the PMD
       filter alone (default), 1 each output on the full seed
   * - ``--estimates-only``
     - the receiver stops after the seed and the trial (7.11)
   * - ``--offset``
     - every burst at this frequency offset in Hz, in place of a uniform
       draw
   * - ``--offset-fix``
     - PMD rotation and dispersion group delay at the offset (7.13) left
       alone (0), corrected at ``T_NCO_VALID`` from the estimate (1), from
       the seed on with the true offset (2), or in the seed and trial as the
       RTL computes it from a stored offset (3), which is the burst's own
       offset unless ``--stored-offset`` gives it in Hz
   * - ``--no-pdl-scale``
     - every step without the PDL scale (s = 256)

7. Targets and results
======================

7.1 Runs
--------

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
       truncation, skew, PRECOMP taps, DPI packing, the frequency search on
       noiseless lag sums (tones at 0, +/-2 GHz and between grid points to
       half a fine step, and ties to the lower index) and a clean burst
       through the receiver, ending with "N passed, M failed"
   * - ``model-stats``
     - 20,000 DP-QPSK bursts of 128 cycles at Es/N0 7 dB, uniform random
       polarization, DGD uniform up to half a symbol between random
       principal states, +/-2 GHz, 15 dB power spread, 340 ps/nm, 500 kHz,
       seed 1, with each lost burst counted at its cause (6.5), ending with
       a PASS or FAIL line against 99%
   * - ``model-dgd``
     - 1,000 bursts at half a symbol of DGD with an even principal-state
       split, otherwise as ``model-stats``, seed 2
   * - ``model-stats16``
     - 20,000 DP-16QAM bursts at Es/N0 14 dB, otherwise as ``model-stats``,
       seed 1
   * - ``model-ber16``
     - DP-16QAM bursts of 512 cycles, 100 per point at Es/N0 17 to 21 dB,
       otherwise as ``model-stats``, seed 1, ending with the penalty at BER
       1e-3 against the 1.0 dB limit
   * - ``model-penalty16``
     - DP-16QAM bursts of 128 cycles, 300 per point at Es/N0 16 to 20 dB,
       no power spread, DGD up to a quarter symbol, otherwise as
       ``model-ber16``
   * - ``model-penalty``
     - DP-QPSK bursts of 512 cycles, 60 per point at Es/N0 9.5 to 11.0 dB,
       500 kHz, true half symbol, normal and frequency (7.6), otherwise as
       ``model-stats``, seed 1, ending with the penalty against the 0.6 dB
       limit
   * - ``model-tracking``, ``model-tracking16``
     - 2,000 bursts of 512 cycles at 1 Mrad/s and Es/N0 8 dB (DP-QPSK) or
       15 dB (DP-16QAM), otherwise as ``model-stats``, seed 1, ending with a
       PASS or FAIL line against 99% of bursts held

``dv/model/osd_ber_theory.py`` gives the BER per bit in AWGN, the Es/N0 at BER
1e-3 and the penalty of a measured curve at 1e-3 against the limit of its
format. QPSK uses 0.5 erfc(sqrt(Es/N0 / 2)) (9.80 dB at 1e-3). DP-16QAM uses
the exact expression for square 16QAM with Gray mapping per axis,
(3/8) erfc(u) + (1/4) erfc(3 u) - (1/8) erfc(5 u) with u = sqrt(Es/(10 N0)),
which gives 16.54 dB at 1e-3. The format is chosen by a trailing ``qam16``
argument.

Seeds 1 and 2 are kept for the two sign-off targets. Every parameter was
chosen on seeds 101 to 120 only, as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Seed
     - Bursts
     - Use
   * - 1
     - 20,000
     - ``model-stats``
   * - 2
     - 1,000
     - ``model-dgd``
   * - 101, 103
     - 4,000 each
     - lag sums for the frequency search sweep, DGD up to half a symbol
   * - 102, 104
     - 1,000 each
     - lag sums for the frequency search sweep, DGD 0.5 even split
   * - 105
     - 2,000 and 500
     - first acquisition check of the chosen search
   * - 106, 107
     - 600 and 200
     - CMA schedule sweep
   * - 108, 109
     - 1,500 and 400
     - loss budget with the truth switches
   * - 110
     - 600
     - half-symbol trial study (7.5)
   * - 111
     - 60 bursts of 512 cycles per point
     - penalty budget
   * - 101 to 104, 112
     - as listed in 7.9
     - second DP-16QAM study
   * - 101, 102, 103, 111, 112
     - as listed in 7.10
     - PMD seed with the true Omega
   * - 1, 2
     - 50 or 20 of 4,095 cycles per run
     - loop runs of 7.14, figures only
   * - 101, 102
     - 4,000 and 1,000
     - PMD estimate in the seed (7.12), trial scores (7.12)
   * - 106, 107
     - 600 and 200
     - CMA schedule with the PMD estimate (7.12)
   * - 113
     - 500 per run
     - PMD rotation and group delay at the offset (7.13)
   * - 121
     - 300 per point
     - accuracy of the PMD estimate (7.11)

7.2 Frequency search
--------------------

The lag sums depend only on the seed taps and the trial, because the first
CMA step reaches the taps at window cycle 20. The sums of every burst were
therefore written once (``osd_stats --dump``) and the search was swept on
them (``osd_stats --replay``). The following table gives the bursts whose
estimate is more than 40 MHz off, on 8,000 bursts with DGD up to half a
symbol (seeds 101 and 103) and on 2,000 bursts at half a symbol with an even
split (seeds 102 and 104).

.. list-table::
   :header-rows: 1

   * - Lag set (weight 1 each)
     - Window cycles
     - DGD up to 0.5
     - DGD 0.5, even split
   * - 1, 2, 3, 4, 6, 8, 12, 16 (frequency unit section)
     - 1 to 7
     - 544 (6.8%)
     - 836 (41.8%)
   * - 1, 2, 4, 8, 16
     - 1 to 7
     - 864 (10.8%)
     - 1,123 (56.2%)
   * - 1, 4, 7, 10, 12, 14, 15, 16 (chosen)
     - 1 to 6
     - 440 (5.5%)
     - 775 (38.8%)
   * - 1, 4, 7, 10, 12, 14, 15, 16 (chosen)
     - 1 to 7
     - 380 (4.8%)
     - 692 (34.6%)
   * - 1, 4, 7, 10, 12, 14, 15, 16 (chosen)
     - 1 to 8
     - 340 (4.3%)
     - 634 (31.7%)

Random draws of 150 lag sets of each size, all holding lag 1, put the best
set of 4 lags at 1.8 times and the best of 6 at 1.3 times the failures of
the best set of 8. Sets with the long lags 10 to 16 do best, because the
residual ISI and DGD crosstalk correlate neighbouring symbols and bias the
short lags. Weights of 2 on the long lags or on lag 1 were 2% to 10% worse
than equal weights. G_C = 128 or G_F = 1,024 with J_F = 8 changed the count by
about 1%, and G_C = 32 raised it by 23%. The choice is therefore the
cheapest that does as well as any: 8 lags, equal weights, G_C = 64, I_C = 20,
G_F = 512 and J_F = 4 (9 fine points, a fine step of 12.5 MHz at P = 64).
The 1 to 6 and 1 to 8 rows assume an NCO that becomes valid one cycle
earlier or later, which the replay does not need.

7.3 CMA schedule
----------------

With a loop delay of 20 cycles every gradient of window cycles 0 to 19 is
taken on the seed taps, so the step reaching the taps by cycle 20 adds up to
``cma_fast_cycles`` x 2^(2 - ``cma_fast_shift``) + (20 - ``cma_fast_cycles``)
x 2^(2 - ``cma_shift``) for a mode of unit gain. At the reset values
(5, 8 and 7) that is 1.375, and the taps overshoot. The following table gives
the acquired bursts of the sweep (600 bursts of seed 106 with DGD up to half
a symbol and 200 bursts of seed 107 at half a symbol with an even split).

.. list-table::
   :header-rows: 1

   * - ``cma_fast_shift``, ``cma_fast_cycles``, ``cma_shift``
     - D = 20
     - D = 14
   * - none, 0, 7
     - 548, 102
     - 551, 105
   * - 6, 4, 7
     - 549, 107
     - 549, 112
   * - 6, 8, 7 (chosen)
     - 547, 109
     - 553, 111
   * - 5, 4, 7
     - 533, 101
     - 544, 112
   * - 4, 2, 7
     - 501, 93
     - 525, 98
   * - 6, 8, 8
     - 545, 96
     - 545, 100
   * - 5, 8, 8
     - 522, 92
     -

At the reset schedule (5, 8 and 7) seed 105 gave 75.2% of 2,000 bursts,
against 88.1% without a fast phase. The chosen schedule adds 0.875 by cycle
20. It is worth one to two points over no fast phase, which is within the
noise of these runs, because most of the losses left lie ahead of the CMA.
``dd_shift`` stays at 9. A CMA delay of 14 cycles instead of 20 gave 92.0%
against 91.3% on seed 108 and 52.3% against 51.8% on seed 109.

7.4 Acquisition
---------------

The acquisition target of the requirements is at least 99% of bursts in
decision-directed lock with no cycle slip at Es/N0 7 dB. The runs of this
section were made before first-order PMD entered the seed, and the model
missed the target with them. With the PMD estimate in the seed it meets the
target (7.15). ``model-stats`` took 22 minutes of wall time with
``MODEL_THREADS=3`` on a shared machine. The results at P = 64 are given in
the following table, with the runs at the earlier loop delays of 17 and 46
cycles for comparison.

.. list-table::
   :header-rows: 1

   * - Run
     - Acquired
     - Frequency error rms, 99%, 99.9%
     - Frequency error above 40 MHz
     - Normal error rms, 99%
   * - ``model-stats``, all bursts
     - 18,950 of 20,000 (94.8%)
     - 190, 481, 3,185 MHz
     - 462 (2.3%)
     - 11.2, 30.3 degrees
   * - ``model-stats``, worst DGD decile
     - 1,462 of 2,000 (73.1%)
     - 475, 2,719, 3,635 MHz
     - 276 (13.8%)
     - 18.0, 55.7 degrees
   * - ``model-dgd``
     - 610 of 1,000 (61.0%)
     - 787, 3,263, 3,699 MHz
     - 310 (31.0%)
     - 24.9, 76.3 degrees
   * - ``model-stats`` at delays 17 and 46, all bursts
     - 18,857 of 20,000 (94.3%)
     - 190, 481, 3,185 MHz
     - 462 (2.3%)
     - 11.2, 30.3 degrees
   * - ``model-stats`` at delays 17 and 46, worst DGD decile
     - 1,435 of 2,000 (71.8%)
     - 475, 2,719, 3,635 MHz
     - 276 (13.8%)
     - 18.0, 55.7 degrees
   * - ``model-dgd`` at delays 17 and 46
     - 588 of 1,000 (58.8%)
     - 787, 3,263, 3,699 MHz
     - 310 (31.0%)
     - 24.9, 76.3 degrees

The estimates do not depend on the loop delays, because the Stokes fit and
the trial come before the equalizer and the frequency window ends before
the first CMA step reaches the taps. With the trial over
the gradient lanes, a ``DET_ON`` of 0x4000 and loop delays of 20 and 50
cycles the same runs gave 90.4% and 52.9%.

The first integration of the model, with lag-by-lag unwrapping, one frame
sync placement for both polarizations and no trial, gave 83.1% and 12.8% on
the same two runs.

7.5 Loss budget
---------------

The loss budget of ``model-stats`` and ``model-dgd`` before first-order PMD
entered the seed, by the rules of 6.5, is given in the following table, next to the budget that
the truth switches measured on seeds 108 (1,500 bursts, DGD up to half a
symbol) and 109 (400 bursts at half a symbol, even split) with the trial
over the gradient lanes (7.4). A switch's share is the rise in the acquired
fraction when it alone replaces the estimate. The budget that the
architecture asks for is a total below 1% with margin.

.. list-table::
   :header-rows: 1

   * - Cause
     - ``model-stats``, by rule
     - ``model-dgd``, by rule
     - Seed 108, by truth switch
     - Seed 109, by truth switch
   * - detection
     - 0
     - 0
     - not switched
     - not switched
   * - gain
     - 0
     - 0
     - not switched
     - not switched
   * - clock phase, half symbol
     - 0.08%
     - 0.6%
     - 2.8% (``-U``)
     - 2.0% (``-U``)
   * - normal
     - 1.60%
     - 23.2%
     - 1.5% (``-T``)
     - 18.5% (``-T``)
   * - frequency
     - 1.07%
     - 10.4%
     - 3.6% (``-Q``)
     - 28.5% (``-Q``)
   * - frame sync
     - 0
     - 0
     - not switched
     - not switched
   * - slips
     - 2.49%
     - 4.8%
     - 1.5% with all three switches
     - 3.0% with all three switches
   * - convergence
     - 0.01%
     - 0
     - 0 with all three switches
     - 0 with all three switches
   * - total
     - 5.25%
     - 39.0%
     - 8.7%
     - 48.3%

The rules and the switches disagree in the split, because a poor frequency
estimate or a wrong half often also leaves a pilot correction or a late bad
block (counted as a slip by rule) and because a burst can carry more than
one poor estimate. With all three switches seed 108 reaches 98.5% and seed
109 reaches 97.0%, so what remains after the estimates is a slip loss of 1.5%
to 3% at 7 dB. The budget with the PMD estimate in the seed is kept in
section 4.2 of the Receiver Microarchitecture (0.74% by rule for
``model-stats``).

The half-symbol trial as first specified scored only the gradient lanes,
about 60 terms per shift, which at 7 dB is too few. It picks the wrong half in about 1% of the bursts without
DGD, where the clock line alone is right, and a wrong half ruins the
fourth-power estimate as well. Without the trial (``-X``) seed 108 gives
93.1% instead of 91.3%, but seed 109 only 26.5% instead of 51.8%, so the
trial is needed at half a symbol of DGD. Two study builds of the model that
score more terms were run on seed 110 (600 bursts, DGD up to half a symbol),
with the results in the following table. The specification then adopted
the trial over every lane.

.. list-table::
   :header-rows: 1

   * - Trial
     - Acquired
     - Clock error above 1/4 symbol
     - Frequency error above 40 MHz
   * - as specified (2 cycles, lanes g P / NG)
     - 91.7%
     - 30
     - 29
   * - 2 cycles, every lane with l >= 3 and l <= P - 5
     - 95.3%
     - 4
     - 10
   * - 4 snapshot cycles (t0 + 4 to t0 + 7), lanes g P / NG
     - 94.8%
     - 7
     - 12

On seeds 108 and 109 the every-lane trial gives 94.2% and 55.0%, against
94.1% and 53.8% with the true half symbol (``-U``), so it removes the loss of
the half-symbol choice. The trial should therefore score more terms than
section 4.1 of the Receiver Microarchitecture gives it.

7.6 Penalty budget
------------------

The penalty target of the requirements is a pre-FEC BER of 1e-3 within
0.6 dB of theory (Es/N0 9.80 dB for QPSK) with 500 kHz combined linewidth.
The model measures the BER of the hard decisions on the payload of bursts of
512 cycles (60 bursts per point, seed 111) at Es/N0 9.5, 10.0, 10.5 and
11.0 dB, and the penalty is the crossing of 1e-3, interpolated in log BER,
minus 9.80 dB. The truth switches ``-Q``, ``-U`` and ``-T`` are set, so that
the BER belongs to tracking and not to acquisition, and only bursts with a
correct frame sync and no pilot correction are counted. Each contribution is
the drop in penalty when that impairment alone is removed, which the
following table gives.

.. list-table::
   :header-rows: 1

   * - Run
     - Penalty at BER 1e-3
     - Contribution
   * - full channel and receiver of 6.3
     - 0.78 dB
     -
   * - linewidth 0
     - 0.75 dB
     - linewidth, 0.03 dB
   * - DGD 0
     - 0.67 dB
     - DGD left by the equalizer, 0.11 dB
   * - dispersion 0
     - 0.63 dB
     - dispersion left by the 9-tap equalizer, 0.15 dB
   * - power spread 0 and floor 0
     - 0.60 dB
     - ADC floor and level, 0.18 dB
   * - ``dd_shift`` 11 instead of 9
     - 0.73 dB
     - decision-directed step, 0.05 dB
   * - ``vv_half`` 4 or 12 instead of 8
     - 0.82 or 0.79 dB
     - Viterbi-Viterbi window, 8 is the best of the three
   * - none of the above impairments
     - 0.34 dB
     - floor of equalizer, decision-directed noise and carrier estimate
   * - none of the above, ``dd_shift`` 13
     - 0.33 dB
     - decision-directed step not part of the floor
   * - none of the above, ``vv_half`` 15
     - 0.31 dB
     - window length not part of the floor

The table above was measured before the loop delays were shortened and
before first-order PMD entered the seed. ``make model-penalty`` runs the
same conditions on seed 1 with the receiver of 6.1 (PMD estimate in the seed,
loop delays of 14 and 44 cycles) and gives a BER of 2.42e-3, 1.47e-3,
8.47e-4 and 4.69e-4 at 9.5, 10.0, 10.5 and 11.0 dB, a penalty of 0.55 dB,
within the 0.6 dB target. On tuning seed 111 the same receiver without PMD
in the seed gave 0.64 dB, and with the true Omega 0.56 dB (7.10), so the
PMD filter is worth about 0.08 dB and the shorter delays most of the rest
of the 0.78 dB above.

Fixed point and LLR scaling are not measured, because the model is floating
point and the BER is taken on hard decisions, which the LLR scale does not
change. The sum of the single contributions (0.52 dB) exceeds the 0.44 dB
between the full and the ideal channel, because the impairments interact. At
the earlier settings the model missed the 0.6 dB target by 0.18 dB before
any fixed-point loss, and it now meets it with 0.05 dB to spare. The
floor of 0.3 dB does not move with the decision-directed step or the window
length. Section 7.7 splits the floor further by the effective SNR.

7.7 Effective SNR and the receiver floor
----------------------------------------

The effective SNR of a burst is -10 log10 of the mean of abs(z - s)^2 over
its payload, pilots included, where z is the carrier output after the
quadrant correction and s the transmitted symbol. No gain is fitted, so
the figure includes the equalizer's gain error, and at low Es/N0 it exceeds
the fitted-gain SNR that ``osd_stats`` also prints. Runs pool the errors of
the bursts with a correct frame sync and no slip or bad block. The sweep of
the following table (DP-QPSK, acquisition channel, 300 bursts of seed 103
per point, all of them acquired from 10 dB up) shows the same floor as the
monitor's SNR in the RTL, so the floor belongs to the algorithm and the
test channel and not to fixed point.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - 7
     - 10
     - 13
     - 16
     - 20
     - 25
     - 30
   * - Effective SNR (dB)
     - 7.06
     - 9.56
     - 12.09
     - 14.44
     - 16.97
     - 18.89
     - 19.74

The floor was split by removing one impairment or one receiver
simplification at a time on the same bursts, with the results of the
following table. A share is the drop in error power when the item alone is
removed, as a fraction of the error power above the ASE.

.. list-table::
   :header-rows: 1

   * - Run (``osd_stats`` options)
     - 20 dB
     - 30 dB
     - Share at 30 dB
   * - full channel and receiver
     - 16.97
     - 19.74
     -
   * - ADC floor off (``-F 0``)
     - 17.78
     - 21.47
     - 36%
   * - ADC floor, rounding and clipping off
     - 17.86
     - 21.66
     - 40%
   * - DGD off (``-d 0``)
     - 17.70
     - 21.22
     - 32%
   * - dispersion off (``-c 0``)
     - 17.34
     - 20.38
     - 15%
   * - power spread off (``-w 0``)
     - 17.31
     - 20.42
     - 16%
   * - phase noise off (``-L 0``)
     - 17.11
     - 20.02
     - 7%
   * - true clock phase, frequency or normal (``-U``, ``-Q``, ``-T``)
     - 16.94 to 17.01
     - 19.70 to 19.81
     - below 1%
   * - ``vv_half`` 4 or 15 (``-V``)
     - 17.06, 16.83
     - 19.90, 19.50
     -
   * - ``cma_shift`` 9 or ``dd_shift`` 11 (``-A``, ``-B``)
     - 16.76, 16.74
     - 19.61, 19.31
     -
   * - windowed-sinc interpolator (``--sinc``)
     - 16.67
     - 19.36
     -
   * - bursts of 512 cycles (``-l 512``)
     - 17.52
     - 20.87
     -
   * - every impairment off
     - 19.55
     - 27.56
     - 8% left
   * - every impairment off, sinc and the three truths
     - 19.63
     - 29.43
     -

The largest share is the ADC floor of 1 LSB RMS per lane, because a burst
at -7.5 dB of the power spread sits only 16.6 dB above it. The DGD share
is the time the taps take to converge and not the nine taps. A noiseless
burst at half a symbol of DGD, without floor or dispersion and with the
sinc interpolator, reaches 19.9 dB over 128 cycles, 22.5 dB over 512 and
27.6 dB over 2,048, because the loop delays hold the CMA and
decision-directed time constants at 32 and 64 cycles (tap update section,
loop gain). What remains with every impairment off is mostly the cubic
interpolator, which alone limits a noiseless burst to between 30 and 51 dB,
depending on the fractional clock phase. With noise the sinc interpolator is
slightly worse, because the cubic's droop removes out-of-band ASE and floor
that the nine taps pass. No receiver estimate and no step setting is a main
cause.

Two further runs bound the equalizer on the clean nominal channel at
30 dB, with no DGD, PDL, phase noise, offset, floor or power spread and
340 ps/nm (40 bursts of seed 103). The seed alone uses the true normal,
clock and frequency and keeps its taps (``--no-adapt``). The least-squares
bound (``--ls-bound``) fits each butterfly row's 18 taps to the sent
payload of the burst, which is the best that nine half-symbol taps can do on
those samples. The results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Run
     - Cubic interpolator
     - Sinc interpolator
   * - seed alone
     - 25.26 dB
     - 28.68 dB
   * - receiver with the true estimates
     - 27.03 dB
     - 28.45 dB
   * - receiver as specified
     - 26.81 dB
     - 28.02 dB
   * - least-squares bound
     - 29.23 dB
     - 29.20 dB

The nine taps do not bound the floor, and the pre-compensation taps leave
only 0.5 dB between the seed with the sinc interpolator and the bound. The
cubic interpolator's droop varies with the clock phase, so the seed cannot
hold it, and adaptation wins back 1.8 of its 3.4 dB within a burst.

7.8 DP-16QAM
------------

The acquisition target for DP-16QAM is 99% of bursts in decision-directed
lock with no cycle slip at Es/N0 14 dB, in the channel of ``model-stats``.
``QAM_CFG`` was tuned on seeds 101 to 111 (60 bursts each, 660 in all) from
the first reset value 0x00060898, with the results of the following table.
Only ``bps_half`` matters. The other fields move the count by at most two
bursts, except ``rde_shift`` 7, which sits at the edge of the radius loop's
stability margin.

.. list-table::
   :header-rows: 1

   * - ``QAM_CFG`` fields changed from 0x00060898
     - Acquired
     - Effective SNR
   * - none (``bps_half`` 6)
     - 520 (78.8%)
     - 12.80 dB
   * - ``bps_half`` 3
     - 189 (28.6%)
     - 12.99 dB
   * - ``bps_half`` 10
     - 583 (88.3%)
     - 12.75 dB
   * - ``bps_half`` 15 (chosen)
     - 605 (91.7%)
     - 12.70 dB
   * - ``bps_half`` 15, ``rde_shift`` 7, 9 or 10
     - 564, 605, 604
     - 12.51 to 12.77 dB
   * - ``bps_half`` 15, ``dd16_shift`` 10
     - 605 (91.7%)
     - 12.67 dB
   * - ``bps_half`` 15, ``rde_cycles`` 0 or 24
     - 605, 604
     - 12.74, 12.65 dB
   * - ``bps_half`` 15, no DGD
     - 659 (99.85%)
     - 12.93 dB

The tuning chose 0x000F0898. The design review then lowered the radius and
decision-directed steps for their loop margins (``rde_shift`` 9,
``dd16_shift`` 10, the Receiver Microarchitecture Specification, section
7.7.4), which the table shows to move the count by at most one burst, and
the register reset to 0x000F08A9. At that word and with loop delays of 17
and 46 cycles, every burst but 23 that ``model-stats16`` lost was a slip at
a DGD near half a symbol, where the taps had not converged by the end of
the preamble. The study of 7.9 then shortened the CMA and radius-directed
loop delay to 14 cycles and the decision-directed one to 44, and set
``dd16_shift`` to 9, so the register now resets to 0x000F0899.

``model-stats16`` gave the results of the following table, with each lost
burst counted at its cause (6.5). The rows at the earlier settings are kept
for comparison. The run at the current settings took 21 minutes of wall
time with three threads on a shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Acquired
     - Lost to slips
     - Lost to other causes
     - Effective SNR
   * - 0x000F0899, delays 14 and 44, all bursts
     - 19,358 of 20,000 (96.8%)
     - 625 (3.12%)
     - normal 5, convergence 12
     - 12.86 dB
   * - 0x000F0899, delays 14 and 44, worst DGD decile
     - 1,595 of 2,000 (79.8%)
     - 395 (19.8%)
     - normal 5, convergence 5
     - 12.41 dB
   * - 0x000F08A9, delays 17 and 46, all bursts
     - 18,544 of 20,000 (92.7%)
     - 1,433 (7.17%)
     - normal 7, convergence 16
     - 12.71 dB
   * - 0x000F08A9, delays 17 and 46, worst DGD decile
     - 1,212 of 2,000 (60.6%)
     - 772 (38.6%)
     - normal 7, convergence 9
     - 12.21 dB

The model missed the 99% target at these settings by 2.2 points. With the
PMD estimate in the seed it acquires 99.94% (7.15). Against the earlier
settings the lost bursts fall from 1,456 to 642, and those of the worst DGD
decile from 788 to 405, so that decile still carries most of the losses.
Frame sync was correct in every burst and no frequency error exceeded
40 MHz.

The penalty of DP-16QAM in the acquisition channel is measured with
``model-ber16`` (seed 1, 100 bursts of 512 cycles per point, 500 kHz
linewidth). Only bursts with a correct frame sync and no pilot correction
count. The BER at the current settings, and the BER and effective SNR of the
earlier run at 0x000F0898 and delays of 17 and 46 cycles, are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - 17
     - 18
     - 19
     - 20
     - 21
   * - BER
     - 3.80e-3
     - 2.06e-3
     - 1.11e-3
     - 6.11e-4
     - 3.54e-4
   * - BER, delays 17 and 46
     - 4.13e-3
     - 2.35e-3
     - 1.33e-3
     - 7.67e-4
     - 4.70e-4
   * - Effective SNR (dB), delays 17 and 46
     - 15.40
     - 16.06
     - 16.68
     - 17.25
     - 17.76

The curve crosses 1e-3 at 19.17 dB, a penalty of 2.63 dB against the
1.0 dB target, where the earlier run crossed at 19.5 dB (2.97 dB). In the
earlier run the pooled effective SNR at the crossing was 16.97 dB, so 2.55 dB
of the penalty was the floor of 7.7, and the other 0.43 dB appeared because
the BER was 1.3 to 2.3 times the theory at the pooled effective SNR.

The top-level penalty test runs at nominal power and DGD up to a quarter
symbol. ``model-penalty16`` runs the same conditions in the model (seed 1,
300 bursts of 128 cycles per point, no power spread, DGD up to 0.25 symbol,
500 kHz, the acquisition channel otherwise) and gives the results of the
following table, next to the earlier runs.

.. list-table::
   :header-rows: 1

   * - Run
     - BER at 16, 17, 18, 19, 20 dB
     - Effective SNR at 16, 17, 18, 19, 20 dB
     - Penalty
   * - ``model-penalty16``, 0x000F0899, delays 14 and 44
     - 6.22e-3, 3.12e-3, 1.45e-3, 6.35e-4, 2.67e-4
     - 14.87, 15.67, 16.44, 17.16, 17.83 dB
     - 1.91 dB
   * - 0x000F08A9, delays 17 and 46, 128 cycles
     - not run, 3.74e-3, 1.85e-3, 8.77e-4, 4.05e-4
     - not run, 15.47, 16.21, 16.89, 17.51 dB
     - 2.28 dB
   * - 0x000F08A9, delays 17 and 46, 512 cycles, 80 bursts per point
     - not run, 2.80e-3, 1.34e-3, 6.04e-4, not run
     - not run, 15.76, 16.48, 17.18 dB, not run
     - 1.83 dB

The current settings gain 0.37 dB, but the penalty still misses the 1.0 dB
target. With the PMD estimate in the seed ``model-penalty16`` gives 1.77 dB
(7.15). At the crossing (18.45 dB) the effective SNR is 16.76 dB, so the
floor accounts for 1.69 dB and a BER above the theory at the effective SNR
for the other 0.22 dB. The 512-cycle bursts gain from the longer time for
the taps to converge.

7.9 Second DP-16QAM study
-------------------------

The study looked for settings and small mechanisms of the tap update that
raise DP-16QAM acquisition at 14 dB and hold lock under rotation, and split
the penalty at the top-level penalty test's conditions. Every figure was
taken on the tuning seeds of the following table, at 0x000F08A9 and loop
delays of 17 and 46 cycles unless stated.

.. list-table::
   :header-rows: 1

   * - Seed
     - Bursts
     - Use
   * - 101
     - 600 of 128 cycles
     - acquisition at 14 dB (DP-QPSK at 7 dB), channel of ``model-stats16``
   * - 102
     - 200 of 128 cycles
     - the same at half a symbol of DGD with an even split
   * - 103, 104
     - 50 of 4,095 cycles
     - tracking at 15 dB and 1 Mrad/s (``--rotation 1e6``), channel of
       ``model-stats16`` otherwise
   * - 112
     - 300 of 128 cycles per point
     - penalty at the conditions of ``model-penalty16``

The acquired bursts of the truth switches (6.5) and of the schedule, payload
and delay variants are given in the following table. A schedule is written
as (``cma_fast_shift``, ``cma_fast_cycles``, ``cma_shift``), and (6, 8, 7)
is used unless stated.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed 101, of 600
     - Seed 102, of 200
   * - delays 17 and 46
     - 545 (90.8%)
     - 116 (58.0%)
   * - true half symbol, normal or frequency (``-U``, ``-T``, ``-Q``)
     - 548, 557, 551
     - 107, 130, 124
   * - all three truths
     - 553
     - 128
   * - schedules (6, 8, 6), (6, 16, 7), (5, 4, 7), (5, 8, 7), (4, 4, 7)
     - 424, 525, 534, 468, 308
     - 66, 97, 110, 71, 34
   * - schedules (6, 8, 8), (6, 16, 8), (5, 8, 8)
     - 534, 526, 494
     - 85, 92, 73
   * - no fast phase, ``cma_shift`` 7 or 8
     - 537, 478
     - 91, 6
   * - ``rde_shift`` 8
     - 544
     - 116
   * - fast radius-directed step 2^-5 for 8 or 16 payload cycles
       (``--rde-fast``)
     - 543, 539
     - 116, 116
   * - CMA kept for 8 or 16 payload cycles (``--cma-keep``)
     - 289, 12
     - 104, 32
   * - radius-directed error to the end (``--no-dd``), or beside the
       decision-directed one (``--rde-keep 1``)
     - 544, 545
     - 116, 116
   * - CMA loop delay 16, 15 or 14 (``-W``)
     - 563, 570, 577
     - 124, 147, 174
   * - CMA loop delay 13 or 12, shorter than the pipeline allows
     - 582, 588
     - 189, 195
   * - CMA delay 14 with radius-directed delay 17, and the reverse
     - 577, 545
     - 173, 116
   * - delays 14 and 44, schedules (6, 8, 8), (5, 4, 8), (6, 4, 7)
     - 555, 536, 567
     - 126, 113, 156
   * - delays 14 and 44, ``dd16_shift`` 10 or 9
     - 577, 577
     - 174, 174

The estimates cost little, because the three truths together add 1.3
points on seed 101 and 6 on seed 102. No payload variant moves the count,
so the losses are fixed by the state of the taps at the end of the
preamble. Every other schedule loses against (6, 8, 7), with a larger or a
smaller step, at both delays, so DP-16QAM keeps the DP-QPSK schedule and no
register of its own.
The lever is the loop delay of the preamble CMA. The delay of 14 cycles
comes from one stage less in the tap update and a tap path two cycles
shorter in the equalizer, which the tap update section gives as the
shortest that the stage rule allows. DP-QPSK at 7 dB gains less from the
same change, from 569 to 571 bursts on seed 101 and from 119 to 127 on seed
102.

Tracking was measured on long bursts, with the results of the following
table. A burst counts as held when it is acquired by the rule of 6.4, which
includes no pilot correction and no bad block over the whole burst.

.. list-table::
   :header-rows: 1

   * - Run
     - Held, of 50
     - Effective SNR
   * - delays 17 and 46, ``dd16_shift`` 10
     - 24
     - 13.21 dB
   * - the same without rotation
     - 48
     - 14.27 dB
   * - delays 17 and 46, ``dd16_shift`` 9
     - 45
     - 13.69 dB
   * - radius-directed error to the end, ``rde_shift`` 8, 9 or 10
     - 2, 1, 1
     - 13.79, 13.76, 13.31 dB
   * - radius-directed error beside the decision-directed one, every cycle
     - 32
     - 13.43 dB
   * - radius-directed error on even and decision-directed errors on odd
       window cycles
     - 7
     - 13.20 dB
   * - delays 14 and 44, ``dd16_shift`` 10
     - 25
     - 13.21 dB
   * - delays 14 and 44, ``dd16_shift`` 9 (adopted)
     - 48
     - 13.68 dB
   * - delays 14 and 44, ``dd16_shift`` 10, PDL 3 dB
     - 5
     - 13.22 dB
   * - delays 14 and 44, ``dd16_shift`` 9, PDL 3 dB
     - 27
     - 13.23 dB

The radius-directed error alone does not hold lock. Nearly every burst
takes a pilot correction even though its effective SNR is as good as with
decision-directed LMS, most likely because the radius error does not see
the phase of a row. The
decision-directed step is the lever, and at ``dd16_shift`` 9 the lag at
1 Mrad/s halves to 0.046 rad. The loop model of the tap update section gives
that step a margin of 1.13 without PDL and 0.85 at 3 dB PDL against the
delay of 44 cycles. The runs at 3 dB PDL show no divergence within 4,095
cycles, and 7 and 13 of their losses are put down to the normal. The model
has no divergence detection or re-seed, which back up the step in the
hardware. On seed 104 the adopted settings hold 48 of 50 bursts at
``dd16_shift`` 9 and 26 at 10.

The penalty was split as in 7.7, on the bursts of seed 112 at Es/N0 19 dB,
with the results of the following table. A share is the drop in
error power above the ASE when the item alone is removed. The equivalent
Es/N0 is the one at which the theory gives the measured BER, so 19 dB
would mean no loss.

.. list-table::
   :header-rows: 1

   * - Run
     - Effective SNR
     - BER
     - Share
     - Equivalent Es/N0
   * - delays 17 and 46, 0x000F08A9
     - 16.95 dB
     - 8.3e-4
     -
     - 16.70 dB
   * - ADC floor off
     - 17.42 dB
     - 4.7e-4
     - 27%
     - 17.16 dB
   * - ADC floor, rounding and clipping off
     - 17.46 dB
     - 4.5e-4
     - 29%
     - 17.21 dB
   * - dispersion off
     - 17.27 dB
     - 5.3e-4
     - 19%
     - 17.07 dB
   * - phase noise off
     - 17.21 dB
     - 5.8e-4
     - 15%
     - 17.00 dB
   * - DGD off
     - 17.12 dB
     - 6.5e-4
     - 10%
     - 16.91 dB
   * - every impairment off
     - 18.40 dB
     - 8.8e-5
     - 75%
     - 18.31 dB
   * - windowed-sinc interpolator
     - 16.72 dB
     - 1.2e-3
     -
     - 16.41 dB
   * - true clock phase, normal and frequency
     - 16.93 dB
     - 8.5e-4
     -
     - 16.69 dB
   * - CMA loop delay 14
     - 17.15 dB
     - 6.5e-4
     - 12%
     - 16.91 dB
   * - ``dd16_shift`` 9
     - 16.95 dB
     - 8.2e-4
     -
     - 16.71 dB

Without the power spread the ADC floor is still the largest share,
followed by the dispersion left by the nine taps and the phase noise, while
DGD up to a quarter symbol takes only 10%. The shorter delay gains 0.2 dB of
equivalent Es/N0 at 19 dB, and over the whole curve of seed 112 (16 to
20 dB) the penalty falls from 2.21 to 1.91 dB. ``dd16_shift`` 9 changes
nothing without rotation. Even with every impairment off, the BER at 19 dB
is that of the theory at 18.3 dB. Most of the penalty is therefore the floor
of 7.7 (ADC floor, the dispersion left by nine taps, phase noise and the
interpolator), which the tap-update settings studied here do not reach, and
not the estimates.

A preamble schedule of its own for DP-16QAM, a fast radius-directed phase,
CMA in the payload and a radius-directed mode to the end of the burst were
therefore not adopted.

7.10 First-order PMD with the true Omega
----------------------------------------

The architecture adds first-order PMD to the seed (section 5.4 of the
architecture). Before the estimate was modelled, the gain of a seed that
holds the true Omega was measured with the switch ``-P``. The seed then
holds the channel's DGD and slow principal state (truth codes 7 and 9 to 11),
together with the true clock phase and half symbol of ``-U``, so the trial
is skipped. The taps are a[k] J^-1 + d[k] J^-1 (p . sigma), where a and d
are half the sum and half the difference of the pre-compensation advanced
and delayed by DGD / 2. Each of the two is fitted over the nine taps in
double precision like the pre-compensation of section 5, with the main
cursor of the pulse delayed by the same amount set to one. Every other
estimate is the receiver's own. The runs use the settings of 6.3 and the
tuning seeds given with each table, and each run with ``-P`` is compared
with the same bursts without it. 1,000 DP-QPSK bursts took 17 s of wall time
with ``-j 4`` on an idle machine and about 60 s on the loaded machine of
these runs, which set the run sizes below.

The acquisition runs are given in the following table. The DP-QPSK runs
(``osd_stats -n 20000 -s 101`` and ``osd_stats -n 1000 -s 102 -d 0.5 -D -E``)
take the channels of ``model-stats`` and ``model-dgd``, and the DP-16QAM run
(``osd_stats -q -e 14 -n 5000 -s 101``) that of ``model-stats16``.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed without PMD
     - Seed with the true Omega (``-P``)
   * - DP-QPSK, 7 dB, 20,000 bursts, seed 101
     - 18,887 (94.44%)
     - 19,854 (99.27%)
   * - the same, worst DGD decile
     - 1,417 (70.85%)
     - 1,947 (97.35%)
   * - DP-QPSK, 7 dB, DGD 0.5 with an even split, 1,000 bursts, seed 102
     - 586 (58.6%)
     - 928 (92.8%)
   * - DP-16QAM, 14 dB, 5,000 bursts, seed 101
     - not yet run on seed 101 (96.8% on seed 1, 7.8)
     - 4,999 (99.98%)
   * - the same, worst DGD decile
     - not yet run (79.8% on seed 1, 7.8)
     - 500 (100%)

With the true Omega the DP-QPSK losses of seed 101 fall from 1,113 to 146
bursts. The frequency estimate gains most, because the fourth-power lag
sums are taken on outputs that no longer mix the two polarizations. The
bursts more than 40 MHz off fall from 499 to 55, and the frequency loss by
rule from 261 to 1. What remains is the normal (74 bursts, the Stokes fit
does not depend on the seed) and slips (71 bursts). DP-16QAM with the true Omega loses
one burst of 5,000, to a slip. At half a symbol with an
even split the true Omega lifts seed 102 from 58.6% to 92.8%, and 70 of the
72 bursts it still loses are lost to the normal, which the Stokes fit gets
wrong at that DGD. The runs with ``-P`` also take the true half symbol. The share of the half symbol alone (``-U`` without ``-P``) is
not yet measured on these seeds.

The penalty runs are given in the following table. The DP-QPSK run is that
of 7.6 (``osd_stats -n 60 -l 512 -s 111 -L 500e3 -Q -U -T -e E``, with
``-P`` added), and the DP-16QAM run is that of ``model-penalty16`` on tuning
seed 112 (``osd_stats -q -n 300 -l 128 -w 0 -d 0.25 -s 112 -L 500e3 -e E``).
The penalty is taken at BER 1e-3 by ``osd_ber_theory.py`` as in 7.1.

.. list-table::
   :header-rows: 1

   * - Run
     - BER without PMD
     - BER with ``-P``
     - Penalty without, with
   * - DP-QPSK, 9.5, 10.0, 10.5, 11.0 dB
     - 2.61e-3, 1.61e-3, 9.38e-4, 5.31e-4
     - 2.44e-3, 1.49e-3, 8.58e-4, 4.72e-4
     - 0.64 dB, 0.56 dB
   * - DP-16QAM, 16, 17, 18, 19, 20 dB
     - 6.20e-3, 3.10e-3, 1.45e-3, 6.32e-4, 2.62e-4
     - 5.93e-3, 2.91e-3, 1.32e-3, 5.57e-4, 2.23e-4
     - 1.91 dB, 1.78 dB

The true Omega gains 0.08 dB for DP-QPSK, which brings the model within the
0.6 dB target, and 0.13 dB for DP-16QAM, where the floor of 7.7 keeps the
penalty well above the 1.0 dB target. The effective SNR at 19 dB rises from
17.16 to 17.25 dB.

Tracking was run on 50 bursts of 4,095 cycles at 1 Mrad/s, 1 dB above the
acquisition points, in the channel of ``model-stats`` otherwise
(``osd_stats -q -e 15 -n 50 -l 4095 -s 103 --rotation 1e6`` and
``osd_stats -e 8 -n 50 -l 4095 -s 103 --rotation 1e6``), with the results of
the following table. A burst counts as held by the rule of 6.4.

.. list-table::
   :header-rows: 1

   * - Run
     - Held without PMD
     - Held with ``-P``
     - Effective SNR without, with
   * - DP-16QAM, 15 dB, seed 103
     - 48 of 50
     - 48 of 50
     - 13.68 dB, 13.68 dB
   * - DP-QPSK, 8 dB, seed 103
     - 49 of 50
     - 50 of 50
     - 8.28 dB, 8.28 dB

Over 4,095 cycles the taps converge whatever the seed, so the true Omega
changes neither the effective SNR nor, for DP-16QAM, the count. The DP-16QAM
bursts lost with and without it slip under the rotation, and the one
DP-QPSK burst lost without it is a late slip.

7.11 Accuracy of the PMD estimate
----------------------------------

The estimate of the timing unit, modelled bit for bit (6.1), was run alone
(``--estimates-only``, the receiver stops after the trial) at fixed DGD
values, with the results of the following table. Each point holds 300 bursts
of tuning seed 121 in the channel of ``model-stats`` (340 ps/nm, 15 dB power
spread, +/-2 GHz, random polarization and principal state), run as
``osd_stats --estimates-only --pmd 3 -n 300 -s 121 -e E -g PDL -d DGD -D``.
The state error is the angle between the estimated and the true slow
principal state, both on the half of the clock phase, over the bursts with
DGD above zero.

.. list-table::
   :header-rows: 1

   * - Es/N0, PDL
     - DGD (symbols)
     - 0
     - 0.1
     - 0.2
     - 0.3
     - 0.4
     - 0.5
   * - 7 dB, 0 dB
     - DGD error rms (mean)
     - 0.069 (+0.063)
     - 0.040 (+0.015)
     - 0.038 (+0.007)
     - 0.037 (+0.005)
     - 0.035 (+0.002)
     - 0.035 (-0.028)
   * - 7 dB, 0 dB
     - state error rms, 99%
     -
     - 34.8, 94.1 deg
     - 19.0, 38.9 deg
     - 15.2, 32.1 deg
     - 13.9, 29.8 deg
     - 13.6, 29.4 deg
   * - 7 dB, 3 dB
     - DGD error rms (mean)
     - 0.074 (+0.068)
     - 0.041 (+0.014)
     - 0.040 (+0.003)
     - 0.038 (-0.001)
     - 0.037 (-0.002)
     - 0.037 (-0.030)
   * - 7 dB, 3 dB
     - state error rms, 99%
     -
     - 40.8, 89.9 deg
     - 26.0, 52.8 deg
     - 22.5, 42.8 deg
     - 21.4, 39.9 deg
     - 21.1, 38.4 deg
   * - 14 dB, 0 dB
     - DGD error rms (mean)
     - 0.038 (+0.035)
     - 0.022 (+0.006)
     - 0.022 (+0.003)
     - 0.021 (+0.002)
     - 0.020 (+0.001)
     - 0.019 (-0.016)
   * - 14 dB, 0 dB
     - state error rms, 99%
     -
     - 20.2, 41.3 deg
     - 13.1, 27.3 deg
     - 11.5, 23.6 deg
     - 10.9, 23.8 deg
     - 10.8, 24.6 deg
   * - 14 dB, 3 dB
     - DGD error rms (mean)
     - 0.045 (+0.041)
     - 0.025 (+0.004)
     - 0.024 (-0.002)
     - 0.023 (-0.003)
     - 0.021 (-0.003)
     - 0.021 (-0.017)
   * - 14 dB, 3 dB
     - state error rms, 99%
     -
     - 28.7, 58.0 deg
     - 21.5, 40.8 deg
     - 19.9, 36.1 deg
     - 19.4, 33.9 deg
     - 19.1, 33.6 deg

The DGD error is about 0.04 symbol rms at 7 dB and 0.02 symbol at 14 dB.
Noise adds to abs(v) and not to abs(C0'), so the estimate is biased upward
at zero DGD (by 0.06 symbol at 7 dB) and clipped at half a symbol. The state
is the weaker part. Its error shrinks with the DGD, which is where it
matters, and at 14 dB it stays near 11 degrees, because most of it is not
noise. On noiseless bursts at 340 ps/nm (60 bursts, DGD 0.3 and 0.5) the
upper cross term of the quadrature entry leaves 9.6 and 9.2 degrees, and a
cross entry averaged over both adjacent products would leave 4.4 and 3.6
degrees. Without dispersion both forms leave below 0.8 degree. 3 dB of PDL
adds about 8 degrees at every DGD, because the in-phase part that it adds to
the lines is ignored.

The sign convention was checked against the channel. The model's channel
delays its first principal state by DGD / 2, and the estimate points to that
state at the receiver (0.5 degree on the noiseless bursts of
``model-selftest``).

No burst of the 7,200 had a weak clock line (rho at 340 ps/nm lies near
0.08 against the reset threshold of 0.0156), so the fall-back to Omega = 0
never acted at these conditions. It acts only on bursts whose clock phase
is not trusted either, such as a noise-only or a degenerate preamble, where
the seed without PMD is the safe choice. Because abs(Z) holds both the
trace and the vector line, a separate threshold for the PMD estimate would
add nothing.

7.12 Seed with the PMD estimate
-------------------------------

The receiver of 6.1 takes the estimate of the timing unit into the seed
through the filter table and the seed engine, and the trial compares the
plus seed at shift 0 with the minus seed at shift h on the summed output
power. The acquisition runs on the tuning seeds of 7.10 are given in the
following table (``osd_stats -n 4000 -s 101`` and
``osd_stats -n 1000 -s 102 -d 0.5 -D -E``, the default receiver). The first
4,000 bursts of seed 101 are the first 4,000 of the runs of 7.10, because
every draw is keyed on the burst index.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed without PMD
     - True Omega (``-P``)
     - Estimate
   * - DP-QPSK, 7 dB, seed 101
     - 94.44% of 20,000
     - 99.27% of 20,000
     - 99.00% of 4,000
   * - the same, worst DGD decile
     - 70.85%
     - 97.35%
     - 97.0%
   * - DP-QPSK, DGD 0.5 with an even split, seed 102
     - 58.6% of 1,000
     - 92.8% of 1,000
     - 92.9% of 1,000

The estimate gives nearly all of the gain of the true Omega, although its
state is off by 10 to 20 degrees (7.11), because the error of the filter
grows only with the product of the DGD and the angle, and the preamble CMA
removes what is left. On seed 101 the trial took shift h in 154 bursts and
left 48 with a clock phase more than a quarter symbol off, and one burst was
lost to that cause.

The trial score over the summed output power was compared with the score
of each output on the full seed (``--trial-score 1``) only at P = 8, on
2,000 bursts of seed 101 (``osd_stats -p 8 -n 2000 -s 101``). There the
clock phase with the trial's shift is more than a quarter symbol off in 630
bursts with the summed score and in 544 with the score of each output, and
neither build acquires more than 5% at 7 dB, because 232 samples per
polarization leave the clock line too weak. At P = 64 the summed score
leaves 48 of the 4,000 bursts of seed 101 a quarter symbol off, and one of
them is lost to it. The score of each output was not run at P = 64.

The CMA schedule was swept again with the estimate in the seed, on 600 bursts
of seed 106 (DGD up to half a symbol) and 200 bursts of seed 107 (half a
symbol, even split), with the results of the following table
(``osd_stats -n 600 -s 106 -a S -b C`` and
``osd_stats -n 200 -s 107 -d 0.5 -D -E -a S -b C``).

.. list-table::
   :header-rows: 1

   * - ``cma_fast_shift``, ``cma_fast_cycles``
     - Seed 106, of 600
     - Seed 107, of 200
   * - 6, 8 (6.3)
     - 596
     - 185
   * - 6, 0 (no fast phase)
     - 598
     - 182
   * - 5, 4
     - 597
     - 187
   * - 5, 8
     - 566
     - 160

Against the 553 and 111 bursts of the old seed (7.3), every schedule but
(5, 8) acquires nearly all bursts, and the three best differ by no more than
the noise of these runs. The schedule of 6.3, which is the reset value of
``TAP_CFG``, is therefore kept. A fast step of 2^-3 for 8 cycles overshoots
with the better seed as it did before.

7.13 PMD rotation and group delay at the frequency offset
---------------------------------------------------------

The seed is centred on the oscillator, while the burst sits at its offset
f. The PMD filter then leaves the rotation exp(j pi f Omega . sigma), 2 pi f
DGD on the sphere (0.245 rad at 2 GHz and half a symbol), and the dispersion
pre-compensation moves the symbol centres by the group delay at f
(lambda^2 D L f / c, 0.14 symbol at 2 GHz and 340 ps/nm), which the clock
phase taken on the raw signal does not hold. The model's channel applies
dispersion and DGD around the burst's own frequency, which differs from the
fibre only by a common delay, so both errors appear in the model as in the
fibre. The correction of ``--offset-fix`` right-multiplies every tap by
exp(-j pi f Omega . sigma), with the signed Omega of the burst's half, and
moves the interpolator by the group delay. Mode 1 applies it at
``T_NCO_VALID`` with the frequency estimate, while the preamble CMA runs,
and mode 2 applies it to the seed with the true offset, which stands for an
offset stored in the ONU context.

On the seed alone (noiseless, 30 dB, no ADC floor, phase noise or power
spread, true Omega, clock, normal and frequency, taps held, 40 bursts of
seed 103 at half a symbol with an even split) the effective SNR is 25.2 dB
at zero offset and 13.2 dB at +2 GHz, and the correction of the seed brings
it back to 23.0 dB. Each error alone costs about as much: the group delay
without DGD gives 14.6 dB and the rotation without dispersion 17.3 dB.

The acquisition runs at fixed offsets are given in the following table, on
500 bursts of tuning seed 113 at half a symbol with an even split, the case
where the rotation is largest, with the estimate in the seed
(``osd_stats -n 500 -s 113 -d 0.5 -D -E --offset F --offset-fix M``, with
``-q -e 14`` for DP-16QAM). The DP-16QAM runs of mode 1 were not made after
the DP-QPSK runs had shown that mode to gain nothing.

.. list-table::
   :header-rows: 1

   * - Offset, correction
     - DP-QPSK 7 dB, acquired
     - DP-QPSK, frequency off by more than 40 MHz
     - DP-QPSK, effective SNR
     - DP-16QAM 14 dB, acquired
     - DP-16QAM, effective SNR
   * - 0
     - 477 (95.4%)
     - 20
     - 7.32 dB
     - 500 (100%)
     - 13.19 dB
   * - +2 GHz, none
     - 444 (88.8%)
     - 44
     - 7.11 dB
     - 498 (99.6%)
     - 12.89 dB
   * - +2 GHz, at the frequency estimate
     - 437 (87.4%)
     - 44
     - 7.00 dB
     - not run
     - not run
   * - +2 GHz, in the seed
     - 475 (95.0%)
     - 17
     - 7.24 dB
     - 500 (100%)
     - 13.10 dB
   * - -2 GHz, none
     - 448 (89.6%)
     - 32
     - 7.11 dB
     - 494 (98.8%)
     - 12.85 dB
   * - -2 GHz, at the frequency estimate
     - 453 (90.6%)
     - 32
     - 7.01 dB
     - not run
     - not run
   * - -2 GHz, in the seed
     - 480 (96.0%)
     - 15
     - 7.26 dB
     - 500 (100%)
     - 13.10 dB

At 2 GHz and half a symbol of DGD the two errors cost DP-QPSK about 6
points of acquisition, and DP-16QAM 0.3 dB of effective SNR and a few slips.
The loss shows mostly in the frequency estimate, whose lag sums are taken on
the seeded outputs in window cycles 1 to 7, and in the bursts whose normal
is poor. A correction is therefore needed. Applied to the seed it removes
the loss, but applied when the frequency estimate lands it gains nothing,
because the frequency estimate has already been taken on the uncorrected
outputs and the CMA has begun to absorb the errors. The seed should
therefore start from the ONU context's stored offset when that is valid.
The first burst of an ONU keeps the loss, which at DGD uniform up to half a
symbol and uniform offset is a fraction of the figures above, since both
errors scale with the offset and the rotation with the DGD.

Mode 3 models the correction as the RTL builds it (tap update, 7.7.2, and
burst sequencer, 7.2.2). The stored offset is the true offset rounded to
the 20-bit frequency format of the ONU context (LSB 2^-22 turns per
symbol), standing for the value that an earlier burst of the ONU wrote
back. The group-delay step floor(floor(f / 2^4) gd_coef / 2^14) is added to
the 16-bit clock phase after the PMD estimate has been taken on the raw
phase, so the trial's snapshot interpolation, its half and the
interpolator all see it. ``gd_coef`` is the DISP_CFG value for the run's
dispersion and P (7314 at 340 ps/nm and P = 64). The rotation pair is
formed from the offset and the table index of the PMD estimate in the
integer steps of the tap update, and the seed engine turns its filter
pair with it, bit for bit, for the trial taps and both full seeds. The
mode differs from mode 2 in three ways: the trial sees the correction, the
offset and the step are quantized, and the principal state is that of the
estimate rather than its double-precision value.

The runs of mode 3 are given in the following table, on the same 500 bursts
of tuning seed 113 as above and with the same options
(``osd_stats -n 500 -s 113 -d 0.5 -D -E --offset F --offset-fix M -j 4``,
with ``-q -e 14`` for DP-16QAM), measured on this tree for both modes 0
and 3.

.. list-table::
   :header-rows: 1

   * - Offset, correction
     - DP-QPSK 7 dB, acquired
     - DP-QPSK, frequency off by more than 40 MHz
     - DP-QPSK, effective SNR
     - DP-16QAM 14 dB, acquired
     - DP-16QAM, effective SNR
   * - 0, none
     - 476 (95.2%)
     - 20
     - 7.35 dB
     - not run
     - not run
   * - 0, stored offset (mode 3)
     - 476 (95.2%)
     - 20
     - 7.35 dB
     - not run
     - not run
   * - +2 GHz, none
     - 444 (88.8%)
     - 44
     - 7.14 dB
     - 498 (99.6%)
     - 12.92 dB
   * - +2 GHz, stored offset (mode 3)
     - 475 (95.0%)
     - 17
     - 7.27 dB
     - 500 (100%)
     - 13.13 dB
   * - -2 GHz, none
     - 450 (90.0%)
     - 32
     - 7.13 dB
     - 493 (98.6%)
     - 12.89 dB
   * - -2 GHz, stored offset (mode 3)
     - 480 (96.0%)
     - 15
     - 7.28 dB
     - 500 (100%)
     - 13.13 dB

Mode 3 recovers the loss as mode 2 does, 6 points of DP-QPSK acquisition
at either sign and every DP-16QAM burst, so the quantization and the
estimate's principal state cost nothing measurable at 500 bursts. At zero
offset mode 3 gives exactly the bursts of mode 0, because the pair is then
(16384, 0) and the step zero. The figures without correction differ from
those of the first table at -2 GHz (450 against 448 DP-QPSK bursts) and in
the effective SNR, because the tree changed between the two measurements.
The target of 99% acquisition is not met at this corner with or without the
correction, and most of what remains is lost to the normal of the Stokes
fit at half a symbol of DGD (7.10).

The runs above store the burst's own offset. A stored offset that differs
from the burst's own was run with ``--stored-offset`` (the same command
with ``--offset -2e9 --offset-fix 3 --stored-offset S``), with the results
of the following table.

.. list-table::
   :header-rows: 1

   * - Burst offset, stored offset
     - DP-QPSK 7 dB, acquired
     - DP-QPSK, frequency off by more than 40 MHz
     - DP-QPSK, effective SNR
   * - -2 GHz, none (mode 0)
     - 450 (90.0%)
     - 32
     - 7.13 dB
   * - -2 GHz, -1.8 GHz
     - 480 (96.0%)
     - 16
     - 7.27 dB
   * - -2 GHz, +2 GHz
     - 168 (33.6%)
     - 227
     - 6.51 dB

A stored offset 200 MHz from the burst's own keeps the whole gain, and one
of the opposite sign loses most bursts, because the seed is then turned
and the clock phase moved the wrong way by twice the offset. Offsets
between these were not run, so the largest change at which the correction
still gains is not known. The DP-16QAM runs with a stale offset were not
made.

The correction needs a valid context entry, so the first burst of an ONU
after reset, or after its entry was cleared, is received without it and
keeps the loss of the rows without correction. The correction is gated by
its own register bit, ``offset_seed_enable`` (CTRL bit 10), and not by
``freq_prior_enable``, so the NCO prior and the seed can be chosen apart.
The bit is clear at reset, because the gain depends on the ONU's offset
changing little between bursts, which the requirements do not promise.

7.14 Loop delay 38 and the PDL step scale
-----------------------------------------

The decision-directed error is now taken at the raw carrier phase, which
shortens its loop delay from 44 to 38 cycles, and every step is scaled by
the burst's PDL estimate (6.1). The loop runs of the following table were
repeated on the sign-off seeds 1 and 2 with ``build/model/osd_stats``,
bursts of 4,095 cycles, P = 64 and the register reset values, and nothing
was chosen on them. The tracking runs take 50 bursts with DGD up to half a
symbol and 1 Mrad/s (``--rotation 1e6``), the others 20 bursts with DGD up
to a quarter symbol and 3 dB PDL (``-g 3``).

.. list-table::
   :header-rows: 1

   * - Run
     - Options
   * - Tracking, DP-QPSK
     - ``-e 8 -d 0.5 --rotation 1e6``
   * - Tracking, DP-16QAM
     - ``-q -e 15 -d 0.5 --rotation 1e6``
   * - DP-QPSK at 3 dB PDL
     - ``-e 20 -g 3 -d 0.25``
   * - DP-16QAM at 3 dB PDL under rotation
     - ``-q -e 22 -g 3 -d 0.25 --rotation 1e6``
   * - CMA over the DP-QPSK payload at 3 dB PDL
     - ``-e 20 -g 3 -d 0.25 --no-dd``
   * - Radius-directed error over the DP-16QAM payload at 3 dB PDL
     - ``-q -e 20 -g 3 -d 0.25 --no-dd``

The results are given in the following table. A burst is held when it is
acquired by the rule of 6.4 over its whole length, and the effective SNR is
the mean over the held bursts. The earlier model has the delays 14 and 44
and no step scale, with the CMA over the DP-QPSK payload of 6.2 already in
place.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Held, delays 14 and 44
     - Held, delay 38 with the scale
     - Effective SNR, 14 and 44
     - Effective SNR, 38 with the scale
   * - Tracking, DP-QPSK
     - 1, 2
     - 50, 50
     - 50, 50
     - 8.25, 8.29 dB
     - 8.28, 8.31 dB
   * - Tracking, DP-16QAM
     - 1, 2
     - 46, 46
     - 46, 46
     - 13.47, 13.81 dB
     - 13.48, 13.82 dB
   * - DP-QPSK at 3 dB PDL
     - 1, 2
     - 11, 12
     - 19, 20
     - 8.65, 8.72 dB
     - 17.95, 17.94 dB
   * - DP-16QAM at 3 dB PDL under rotation
     - 1, 2
     - 15, 19
     - 18, 19
     - 15.49, 15.51 dB
     - 17.54, 17.86 dB
   * - CMA over the DP-QPSK payload
     - 1, 2
     - 18, 20
     - 19, 20
     - 14.22, 14.11 dB
     - 17.93, 17.91 dB
   * - Radius-directed error over the DP-16QAM payload
     - 1, 2
     - 15, 17
     - 18, 19
     - 17.67, 17.56 dB
     - 17.50, 17.58 dB

The tracking runs do not change, because at 8 and 15 dB without PDL both
loops were already within their margins. At 3 dB PDL and 20 dB the DP-QPSK
decision-directed loop of the earlier model diverged in about half of the
bursts (effective SNR near 8.7 dB), and the CMA over the payload lost about
3.7 dB of effective SNR. With the new delay and scale 19 and 20 of 20
DP-QPSK bursts hold without a bit error, and every loss left in the four
runs at 3 dB PDL on both seeds is an estimate loss of 6.5 (half-symbol clock
phase or normal, one burst each), except one DP-16QAM slip under rotation
on seed 2. Runs of seed 1 at delay 38 without the scale (``--no-pdl-scale``)
hold 19, 15 and 19 bursts in the first three runs at 3 dB PDL (effective SNR
17.50, 17.79 and 17.80 dB), so the shorter delay alone keeps the DP-QPSK
loops stable, and the scale adds three DP-16QAM bursts under rotation on
seed 1 and about 0.4 dB of DP-QPSK effective SNR. The model has no
divergence detection (8), so a loop beyond its margin shows as lost bursts.
The scale also slows the preamble CMA by the estimate's reading, but the
acquisition run of ``model-stats`` (seed 1, 20,000 bursts) gives 94.715%
(18,943) with it, against 94.75% (18,950) before. ``model-stats16`` was not
repeated.

7.15 Sign-off with the PMD estimate
-----------------------------------

The sign-off targets were run on seeds 1 and 2 with the receiver of 6.1,
which holds the PMD estimate of the timing unit in the seed, the
decision-directed loop delay of 38 cycles and the PDL step scale (7.14),
with ``MODEL_THREADS`` of 2 or 3 on a shared machine. Nothing was chosen on
these seeds. The results are given in the following table, each against its
target in the requirements.

.. list-table::
   :header-rows: 1

   * - Target (seed)
     - Result
     - Requirement
   * - ``model-stats`` (1)
     - 19,853 of 20,000 acquired (99.27%), worst DGD decile 97.35%, PASS
     - 99% at 7 dB
   * - ``model-stats16`` (1)
     - 19,992 of 20,000 acquired (99.96%), worst DGD decile 99.90%, PASS
     - 99% at 14 dB
   * - ``model-dgd`` (2)
     - 936 of 1,000 (93.6%), 60 lost to the normal and 4 to slips, FAIL
     - stress case beyond the target's uniform DGD
   * - ``model-penalty`` (1)
     - 0.51 dB at BER 1e-3, PASS
     - 0.6 dB
   * - ``model-penalty16`` (1)
     - 1.74 dB at BER 1e-3, FAIL
     - 1.0 dB
   * - ``model-tracking`` (1)
     - 1,997 of 2,000 held (99.85%), 2 lost to the normal and 1 to the
       frequency at acquisition, no slip, PASS
     - no loss of lock at 8 dB and 1 Mrad/s
   * - ``model-tracking16`` (1)
     - 2,000 of 2,000 held, PASS
     - no loss of lock at 15 dB and 1 Mrad/s

The tracking targets use bursts of 512 cycles rather than the 4,095 cycles
of the top-level tracking test, so that 2,000 bursts fit a run. The rotation
turns the state by about 1.3 rad over each burst, and the 2,000 bursts hold
five times the payload of the 50 bursts of the top-level test. Runs of
4,095 cycles on tuning seed 103 are given in 7.10. A burst counts as held
only when it is also acquired, so the figures include the acquisition
losses at 1 dB above the acquisition points.

7.16 Preamble CMA step for the loop margin
------------------------------------------

The CMA loop over the preamble is closed from window cycle 14 to 31 and has
a margin of 0.99 by the loop model of the tap update section (7.7.4). The
factor 3/4 of the payload CMA, applied from window cycle 14 with the same
rounding (s - floor(s / 4)), would raise it to 1.32. The switch
``--cma-pre-scale 1`` of ``osd_stats`` (``cma_pre_scale`` of the receiver
settings) applies that factor, and 0 keeps the full step. Both settings were
run on the same bursts of tuning seeds with the default receiver of 6.1,
which holds the PMD estimate in the seed, the decision-directed delay of 38
cycles and the PDL step scale. Every run was made as ``osd_stats OPTIONS -j 2
-v --cma-pre-scale 0`` and again with 1, the two side by side, and nothing
was run on the sign-off seeds 1 and 2.

The results are given in the following table. The standard error is that of
the difference of two independent binomial counts,
n sqrt(p0 (1 - p0) / n + p1 (1 - p1) / n). The last column counts the
bursts acquired at one setting only (b and c), which give the standard error
of the paired difference as sqrt(b + c - (b - c)^2 / n).

.. list-table::
   :header-rows: 1

   * - Run
     - Options
     - Full step
     - 3/4 from window cycle 14
     - Difference, standard error
     - Acquired only at full, only at 3/4
   * - DP-QPSK, 7 dB, seed 101
     - ``-n 4000 -s 101``
     - 3,959 (98.98%)
     - 3,958 (98.95%)
     - -1, 9.1
     - 3, 2
   * - DP-QPSK, 7 dB, seed 103
     - ``-n 4000 -s 103``
     - 3,981 (99.52%)
     - 3,980 (99.50%)
     - -1, 6.2
     - 3, 2
   * - DP-QPSK, DGD 0.5 with an even split, seed 102
     - ``-n 1000 -s 102 -d 0.5 -D -E``
     - 930 (93.0%)
     - 932 (93.2%)
     - +2, 11.3
     - 1, 3
   * - DP-16QAM, 14 dB, seed 101
     - ``-q -e 14 -n 2000 -s 101``
     - 1,999 (99.95%)
     - 1,999 (99.95%)
     - 0, 1.4
     - 1, 1
   * - DP-QPSK, 7 dB, 3 dB PDL, seed 104
     - ``-g 3 -n 2000 -s 104``
     - 1,877 (93.85%)
     - 1,861 (93.05%)
     - -16, 15.6
     - 22, 6
   * - the same, seed 114, run after the others as a repeat
     - ``-g 3 -n 2000 -s 114``
     - 1,879 (93.95%)
     - 1,867 (93.35%)
     - -12, 15.4
     - 19, 7

Without PDL the two settings differ by at most two bursts. At 3 dB PDL the
3/4 step loses 16 bursts, beyond one standard error, and the paired counts
(22 bursts lost only with it against 6 lost only with the full step) put the
difference at three standard errors of a paired test. The repeat on seed
114 loses 12 bursts, within one standard error but in the same direction
(19 against 7, 2.4 paired standard errors, taken as
sqrt(b + c - (b - c)^2 / n) for b and c bursts acquired at one setting
only). By the rules of 6.5 the extra
losses of seed 104 go to the normal (79 against 70) and to slips (60
against 53), and those of seed 114 likewise (68 against 60, 59 against
55). At 3 dB the PDL step scale already holds the preamble step near 3/4
(s = 192), and the further factor leaves less correction over the 18 closed
cycles for the bursts whose seed normal is poor. The model therefore keeps
the full preamble step by default, the switch stays for further studies,
and the preamble CMA loop keeps its margin of 0.99.

7.17 L1 metric of the blind phase search
----------------------------------------

An L1 metric (the sum of the two component distances) in place of the
squared distance would remove the squarers of the search. It was measured
in a copy of the model in which only that line of ``bps_metric`` differs,
beside the unchanged model on the same bursts of tuning seeds. Each run was
made with ``--qam-cfg 0x000F0899 -j 2`` (the penalty runs also with
``-t 0``), and nothing was run on the sign-off seeds 1 and 2. The results
are given in the following table.

.. list-table::
   :header-rows: 1

   * - Run
     - Options
     - Squared distance
     - L1 distance
   * - Penalty channel, 14 dB, seed 101
     - ``-q -n 300 -l 128 -w 0 -d 0.25 -L 500e3 -e 14 -s 101``
     - 13.23 dB, BER 1.893e-2
     - 13.23 dB, BER 1.902e-2
   * - the same, 15 dB
     - ``-e 15``
     - 14.11 dB, BER 1.090e-2
     - 14.10 dB, BER 1.097e-2
   * - the same, 16 dB
     - ``-e 16``
     - 14.95 dB, BER 5.793e-3
     - 14.95 dB, BER 5.833e-3
   * - the same, 17 dB
     - ``-e 17``
     - 15.76 dB, BER 2.850e-3
     - 15.76 dB, BER 2.869e-3
   * - Acquisition, 14 dB, seed 102
     - ``-q -e 14 -n 2000 -s 102``
     - 1,999 of 2,000 acquired, 1 slip
     - 1,997 of 2,000 acquired, 3 slips
   * - Tracking, 15 dB, 1 Mrad/s, seed 103
     - ``-q -e 15 -n 400 -l 512 --rotation 1e6 -s 103``
     - 400 of 400, 13.85 dB
     - 400 of 400, 13.84 dB

The figures in dB are the pooled effective SNR. The L1 metric costs at most
0.01 dB of effective SNR from 14 to 17 dB and in the tracking run, but it
lost two more bursts to slips on seed 102. Two bursts of 2,000 are within
the noise of one run, yet no acquisition loss was accepted for this change,
so the squared distance was kept. A longer acquisition run on further
tuning seeds would be needed to adopt the L1 metric.

8. Limitations
==============

The receiver is floating point throughout and does not model DC removal, IQ
orthogonalization, slow clock tracking, loss detection against ``DET_OFF``,
singularity or divergence recovery, payload Stokes re-seeding, pilot
corrections of the polarization order, LLR scaling or the monitor. Its blind
phase search keeps the metric in floating point, with only the distance
limit of 255/512 of the carrier recovery section, and the radius and
decision-directed errors are not rounded. Its detector measures the
sub-block power after the skew correction, where the front end takes it
before. It runs one burst at a time, so ``osd_model_predict_lock`` ignores
neighbouring bursts. Power steps are generated, but the statistics do not
use them, and they use rotation only with ``--rotation``. Because
divergence is not detected, a step beyond its loop margin shows as lost
bursts and not as a re-seed. The trial's Farrow reads zeros outside the
snapshot, which only touches lanes that are not scored.

The PMD estimate, the filter table and the seed engine are bit exact, but
the line entries come from the model's floating-point samples, and the
normalization shift is the model's reading of the timing unit. The channel
has first-order PMD only, so the seed's first-order filter is never tested
against second-order PMD. The correction at the frequency offset (7.13) is
a model study, which the specification does not hold.

The carrier recovery section still gives ``T_NCO_VALID`` = 24 and the
quadrant and noise cycles 24 to 27, and the microarchitecture gives window
cycles 1 to 8 for the frequency estimate. The model follows the frequency
unit section (window cycles 1 to 7, ``T_NCO_VALID`` = 28, quadrant and noise
over cycles 28 to 31). The per-polarization frame sync of 6.1 is the model's
reading of section 8.4 of the Interface and Register Specification, because
the carrier recovery section does not describe it yet.
