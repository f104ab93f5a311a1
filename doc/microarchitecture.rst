=====================================
Ostuni-DSP Receiver Microarchitecture
=====================================

1. Design
=========

The receiver runs on one 400 MHz clock (``clk``) with one synchronous,
active-high reset (``rst``). Each cycle carries P symbols per polarization,
with P = 64 in the product build and P = 8 in the layout build. The control
timeline is counted in cycles and is the same in every build.

A burst is acquired feed-forward while it waits in a 160-cycle delay line.
Gain, clock phase and polarization are estimated from the live preamble at
the front-end output, and the results are handed over when the burst leaves
the delay line. From there the burst runs down the main path one burst at a
time, and the adaptive loops start from the handed-over seed.

The main path is shown below.

.. code-block:: text

   ADC --> frontend --> delay line --> timing --> mimo --> freq (NCO) --> carrier --> demapper --> LLR
              |         (burst_seq)      gain       ^  |        ^            |  |  |
              |                          Farrow     |  +--------+ estimate   |  |  +--> monitor --> reports
              +--> detection, AGC,                  +-- tap_update <---------+  |
                   clock phase, Stokes                  (seed, CMA, DD)         +--> freq feedback
                   (live preamble)

2. Fixed-point formats
======================

Every stage uses the formats below. Signed values are two's complement, and
"1.0" is the code that represents unity.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - ADC sample
     - 8
     - signed code, full scale +/-128
   * - Front-end sample (live bus and delay line)
     - 10
     - signed, LSB = ADC LSB / 4
   * - Gained sample (Farrow output)
     - 12
     - signed, 1.0 = 512
   * - Symbol (equalizer, NCO and carrier outputs)
     - 12
     - signed, 1.0 = 512
   * - Equalizer tap and pre-compensation tap
     - 16
     - signed, 1.0 = 8192
   * - Jones seed element
     - 16
     - signed, 1.0 = 16384
   * - Burst gain
     - 16
     - unsigned, 1.0 = 2048
   * - Phase, clock phase
     - 16
     - unsigned turns, 65536 = one turn (clock phase: one symbol period)
   * - Frequency
     - 20
     - signed turns per symbol, LSB = 2^-22, range +/-0.125
   * - Sub-block power
     - 24
     - unsigned, sum of abs(x)^2 + abs(y)^2 over 16 front-end samples
   * - LLR
     - 5
     - signed, saturated to +/-15, LSB = 1 nat

3. Burst window and sideband
============================

The detector places the start of a burst on the front-end output bus with
the resolution of one sub-block (8 symbols, 16 samples). The cycle that holds
the placed start is t0. Every later step is timed from t0 on the live bus, or
from window cycle 0 on the main path.

The burst window on the main path begins with the cycle that holds the
sample 32 samples (16 symbols) before the placed start, so the true first
symbol always lies inside the window. The window lasts L + 1 + ceil(34 / P)
cycles for a grant of L cycles (L + 2 at P = 64, L + 6 at P = 8). That covers
the preamble and payload of a burst placed 16 symbols early in the last
sub-block of a cycle, with two symbols of margin for the Farrow's integer
offset. ``det_sample`` gives the placed start in samples from
sample 0 of window cycle 0.

The sideband ``osd_sb_t`` travels with the data through every stage and is
delayed with it. ``epoch`` is meaningless ahead of the equalizer, and the
equalizer stamps it with the epoch of the taps that produced each cycle.
``collision`` is set on every window cycle from the one in which the
sequencer sees a power step inside the burst, so a step after window
cycle 0 still reaches the report. ``trial`` marks the snapshot cycles of the half-symbol trial (4.1), which
are never ``active``. ``shift`` is the equalizer's input shift in samples.
It is set by the timing unit on trial replay cycles, and the equalizer stamps
every output cycle with the shift it applied.

4. Acquisition timeline
=======================

The table gives, for each step, the cycles on the live bus (relative to t0)
or on the main path (relative to window cycle 0) in which it runs, and the
cycle by which its result is ready. The names are the constants of
``osd_pkg``.

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Window
     - Ready by
   * - Start placed, job start pulse (``acq.start``, ``det.agc_start``)
     - burst_seq
     - sub-blocks of t0 and t0 + 1
     - t0 + 2 (``T_JOB_START``)
   * - Burst power for the gain
     - frontend
     - t0 + 2 to t0 + 5
     - t0 + 16 (``T_AGC_DONE``)
   * - Stokes moments
     - stokes
     - t0 + 2 to t0 + 16
     - moments closed at t0 + 17
   * - Clock line accumulation
     - timing
     - t0 + 2 to t0 + 30
     - phase at t0 + 40 (``T_CLK_DONE``)
   * - Jacobi sweeps, normal, inverse Jones matrix, confidence, PDL
     - stokes
     - shared solver
     - t0 + 150 (``T_STK_DONE``)
   * - Snapshot of the preamble (``T_SNAP_FIRST``, ``SNAP_CYCLES``)
     - burst_seq
     - t0 + 4 and t0 + 5
     - t0 + 6
   * - Snapshot interpolation through gain and Farrow, held in timing
     - burst_seq, timing
     - t0 + 137 and t0 + 138 on the delay-line bus
     - t0 + 151
   * - Context freed, results in the handover register
     - burst_seq
     -
     - t0 + 150
   * - Trial seed (``trial.seed_valid``)
     - burst_seq
     -
     - t0 + 151 (``T_TRIAL_SEED``)
   * - Trial taps loaded, snapshot replayed at both halves
     - tap_update, timing, mimo
     - t0 + 154 to t0 + 157 at the equalizer input
     - t0 + 166 on ``eq``
   * - Half-symbol decision (``trial.decided``)
     - tap_update
     -
     - t0 + 173 (``T_TRIAL_DECIDE``)
   * - Handover with window cycle 0 at the delay-line output
     - burst_seq
     -
     - window cycle 0
   * - Fourth-power frequency search at the equalizer output
     - freq
     - window cycles 1 to 7 (``T_FRQ_FIRST``, ``T_FRQ_LAST``)
     - applied from window cycle 28 (``T_NCO_VALID``)
   * - Frame sync and polarization order
     - carrier
     - from window cycle 0
     - before window cycle 28
   * - Quadrant and noise estimate
     - carrier
     - window cycles 28 and 29 (``EST_FIRST`` to ``EST_LAST`` of the
       carrier, the last pair whose results reach the first payload beat)
     - before the payload
   * - Decision-directed tracking
     - tap_update, carrier
     - from the first payload symbol
     -

4.1 Half-symbol trial
---------------------

The clock phase of the timing unit is exact only modulo half a symbol, and
near half a symbol of DGD its tie-break fades. The half is therefore chosen
by passing a snapshot of the preamble through the seeded equalizer at both
half-symbol positions before the burst reaches the equalizer. Every step
runs at a fixed cycle after t0, so one trial is in flight at a time and it
always ends before the next burst's snapshot is interpolated (legal starts
are at least 76 cycles apart). Window cycle 0 (w0 below) lies at t0 - 2 at
P = 8, and at t0 - 1 or t0 at P = 64, depending on the sub-block of the
placed start. The steps are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Unit
   * - t0 + 4, t0 + 5
     - live cycles copied into the context's snapshot buffer
       (``T_SNAP_FIRST``, ``SNAP_CYCLES``)
     - burst_seq
   * - t0 + 137, t0 + 138
     - snapshot cycles 0 and 1 on the delay-line bus (``T_SNAP_INTERP``)
     - burst_seq
   * - t0 + 150, t0 + 151
     - interpolated snapshot at the timing output, kept in the hold register
     - timing
   * - t0 + 151
     - ``trial.seed_valid`` with the burst's seed (``T_TRIAL_SEED``)
     - burst_seq
   * - t0 + 154
     - trial seed taps with ``taps.load`` and a new epoch
       (``TRIAL_SEED_LAT``)
     - tap_update
   * - t0 + 154 to t0 + 157
     - replay at the equalizer input, snapshot 0 and 1 at shift 0, then at
       shift h
     - timing, mimo
   * - t0 + 163 to t0 + 166
     - replay outputs on ``eq``
     - mimo
   * - t0 + 173 at the latest
     - ``trial.decided`` and ``trial.shift`` (``T_TRIAL_DECIDE``)
     - tap_update
   * - w0 + 173
     - window cycle 0 at the equalizer input (t0 + 171 to t0 + 173)
     - timing
   * - w0 + 175
     - window cycle 0 in the equalizer's window stage, shift applied
       (t0 + 173 to t0 + 175)
     - mimo

Snapshot. When an acquisition context is allocated, the sequencer copies
live cycles t0 + 4 and t0 + 5 into that context's snapshot buffer, both
polarizations and all 2P samples. There are two buffers, one per context,
behind ``osd_ram_1p``.

Interpolation. At t0 + 137 and t0 + 138 the sequencer places the two
snapshot cycles on the delay-line bus, with ``valid`` high, ``sb.trial`` set,
``sb.active`` clear and ``sb.cycle`` the snapshot index 0 or 1. The burst's
gain and clock phase (the values the handover will carry) are on
``trial.gain`` and ``trial.clk_phase`` in both cycles. The delay-line data of
those two cycles is dropped. Consecutive legal starts leave the previous
window's last cycle on the delay-line bus by t0 + 135, so t0 + 136 to
t0 + 139 hold no window cycle. When that does not hold (an illegal start),
or the context was freed, the trial of the burst is skipped. The timing
unit interpolates the two cycles with ``trial.gain`` and the offset
o = 2 tau of ``trial.clk_phase``, without tracking and without touching the
tracker, and keeps the two output cycles in a hold register. On ``out``
those cycles leave as ordinary guard cycles with ``sb.trial`` clear.

Seed. At t0 + 151 the sequencer pulses ``trial.seed_valid`` with the burst's
seed (``a``, ``b``, ``confident``, as the handover will carry them). The
Stokes result is in the handover register by t0 + 150 and the hold register
is full from t0 + 152, before the replay at t0 + 154. No pulse is given when ``trial_enable`` is clear or
the trial was skipped. The fixed cycle keeps the trial clear of the previous
burst: its window has left the equalizer input by t0 + 148 and the
equalizer's product stage by t0 + 151, three cycles behind its input.

Replay. Three cycles after ``trial.seed_valid`` (``TRIAL_SEED_LAT``) the tap
update presents the seed taps with ``taps.load`` and a new epoch, and the
timing unit puts the held cycles on ``out`` in four consecutive cycles:
snapshot 0 and 1 with ``sb.shift`` = 0, then snapshot 0 and 1 with
``sb.shift`` = h. Here h = +1 when o < 1 sample and h = -1 otherwise, so
o + h stays in [0, 2) and the latency of 8.3 of the interface
specification does not depend on the choice. Replay cycles have ``valid``
high, ``sb.trial`` set, ``sb.active`` clear and ``sb.cycle`` the snapshot
index. The trial load wins over any other tap write in its cycle, and a
write carrying an older epoch is dropped.

Equalizer. A trial cycle is filtered at its own ``sb.shift``: output lane l
is the sum over k of h[k] x[2 l + 4 - k + shift]. The equalizer window
therefore reaches five samples into the previous and next cycles. Every
output cycle carries in ``sb.shift`` the shift that produced it.

Decision. For each replay output carrying the epoch of the trial load (the
handover's own seed load can fall among the replay outputs), the tap update
takes every lane l with l >= 3 for snapshot 0 and l <= P - 5 for snapshot 1,
where the Farrow and equalizer windows lie inside the snapshot. The
reference model showed that the NG gradient lanes alone (about 60 terms per
shift at P = 64) pick the wrong half too often at 7 dB. It sums d = abs(abs(y)^2 - 2^18) over those lanes and both
polarizations (y in symbol codes, 1.0 = 512), giving D_0 for the two cycles
with shift 0 and D_h for the two with shift h. The burst's shift is h when
D_h < D_0 and 0 otherwise. It is given on ``trial.shift`` with a one-cycle
``trial.decided`` pulse by t0 + 173 (``T_TRIAL_DECIDE``), which is no later
than the cycle in which window cycle 0 is in the equalizer's window stage.
The timing main path is 13 cycles long (``LAT_TIMING``) to give the
decision's sums over both polarizations and about 2P lanes their stages.

Use of the decision. The equalizer keeps a decision pending for at most
``TRIAL_HOLD`` = 4 cycles. The window whose cycle 0 reaches the window stage
in that time runs at the pending shift for all its cycles, and a window that
finds no pending decision runs at shift 0. A pending decision that meets no
window cycle 0 is dropped, so it can never reach a later burst. The tap
update builds its gradients at the shift the equalizer applied, and a
mid-burst re-seed keeps it. The report's ``clk_phase`` is the handover
phase plus shift / 2 symbol, with the shift the equalizer applied, which
reaches the monitor in ``sb.shift`` on the main path.

Isolation. Trial cycles never leave the NCO, so no carrier, monitor or LLR
logic sees them. The trial load advances the seed epoch, so decision-directed
updates of the previous burst that land after it are dropped, and after the
trial load no re-seed of the previous burst is loaded. The handover still
loads the seed 4 cycles after ``hov.valid`` with a further epoch, which gives
the same taps.

Reset. A reset clears the hold register, the pending replay and the pending
decision. The delay line delivers nothing that was written before the reset
(7.2.4), so no window of a burst cut by the reset reaches the main path.

4.2 Acquisition loss budget
---------------------------

The reference model attributes every lost burst to one cause by the rules
of the reference model's documentation (section 6.5). The budget below was
measured by ``make model-stats`` (20,000 DP-QPSK bursts at the acquisition
conditions, seed 1) and ``make model-dgd`` (1,000 bursts at half a symbol of
DGD with an even split, seed 2) at the register reset values, with the
first-order PMD estimate in the seed, the trial over the summed output
power and the loop delays of the tap update (14 and 44 cycles). The target
is a total loss below 1%, with margin. ``model-stats`` meets it with 0.26
points of margin. At half a symbol with an even split the normal of the
Stokes fit is the largest cause.

.. list-table::
   :header-rows: 1

   * - Cause
     - Lost, ``model-stats``
     - Lost, ``model-dgd``
     - ``model-stats`` before PMD in the seed
   * - Detection
     - 0.00%
     - 0.0%
     - 0.00%
   * - Gain
     - 0.00%
     - 0.0%
     - 0.00%
   * - Clock phase and half symbol
     - 0.01%
     - 0.0%
     - 0.08%
   * - Normal
     - 0.34%
     - 6.1%
     - 1.60%
   * - Frequency
     - 0.10%
     - 0.0%
     - 1.07%
   * - Frame sync
     - 0.00%
     - 0.0%
     - 0.00%
   * - Convergence
     - 0.00%
     - 0.0%
     - 0.01%
   * - Cycle slips
     - 0.28%
     - 0.4%
     - 2.49%
   * - Total
     - 0.74% (99.26% acquired)
     - 6.5% (93.5% acquired)
     - 5.25% (94.75% acquired)

The PMD filter in the seed removes most of the frequency and slip losses,
because the fourth-power lag sums and the preamble CMA no longer start from
outputs that mix the two polarizations. In the worst DGD decile of
``model-stats`` 97.3% of the bursts are acquired, against 73.1% before. The
budget holds for the offset spread of the acquisition conditions. At
+/-2 GHz and half a symbol of DGD the PMD rotation and the dispersion group
delay at the offset still cost several points (reference model, 7.13),
which a seed corrected from the ONU context's stored offset removes.

5. Latency
==========

The latency from an ADC sample to its LLR is fixed. Each stage has the exact
count below, and a stage that needs fewer cycles pads to it, so the units can
be integrated by count. The counts are the ``LAT_*`` constants of
``osd_pkg``, and the top-level testbench measures the total.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Input register and front end (ADC port to live bus)
     - 8
   * - Delay line
     - 160
   * - Burst gain, Farrow interpolator and trial alignment
     - 13
   * - MIMO equalizer
     - 9
   * - NCO derotation
     - 5
   * - Carrier recovery, frame sync and ambiguity correction
     - 24
   * - Demapper and output register
     - 5
   * - Total
     - 224

6. Unit boundaries
==================

Units talk only through the interfaces in ``rtl/common``. The table lists
each one with its source and its sinks.

.. list-table::
   :header-rows: 1

   * - Interface
     - Source
     - Sinks
     - Content
   * - ``osd_samp_if`` (FE_W)
     - frontend
     - burst_seq, timing, stokes
     - live bus, 2P samples per polarization
   * - ``osd_det_if``
     - frontend, burst_seq
     - burst_seq, frontend
     - sub-block power, gain measurement
   * - ``osd_acq_if``
     - burst_seq, timing, stokes
     - timing, stokes, burst_seq
     - job start, live window, clock phase and Stokes results
   * - ``osd_samp_if`` (FE_W)
     - burst_seq
     - timing
     - delay-line output with sideband
   * - ``osd_handover_if``
     - burst_seq
     - timing, tap_update, freq, monitor
     - acquisition results with window cycle 0
   * - ``osd_samp_if`` (SMP_W)
     - timing
     - mimo, tap_update
     - gained and interpolated samples
   * - ``osd_tap_if``
     - tap_update
     - mimo, monitor
     - butterfly taps with their epoch
   * - ``osd_sym_if``
     - mimo
     - freq, tap_update
     - equalizer output
   * - ``osd_sym_if``, ``osd_rot_if``
     - freq
     - carrier
     - derotated symbols and the phase removed
   * - ``osd_err_if``
     - carrier
     - tap_update
     - decision-directed errors at the equalizer output
   * - ``osd_ffb_if``
     - carrier
     - freq
     - residual frequency
   * - ``osd_trial_if``
     - burst_seq, tap_update
     - timing, tap_update, mimo, monitor
     - half-symbol trial: snapshot gain and phase, trial seed, decision
   * - ``osd_reseed_if``
     - stokes
     - tap_update
     - payload Stokes estimates
   * - ``osd_dem_if``
     - carrier
     - demapper, monitor
     - recovered symbols with framing
   * - ``osd_evt_if``
     - carrier, tap_update, freq
     - monitor
     - per-burst events and estimates
   * - ``osd_wb_if``
     - monitor
     - burst_seq
     - context write-back
   * - ``osd_rpt_if``
     - burst_seq, monitor
     - regfile
     - report reservation and fill
   * - ``osd_ctx_if``
     - regfile
     - burst_seq
     - register access to the context table
   * - ``osd_cfg_if``, ``osd_stat_if``
     - regfile, burst_seq
     - every unit, regfile
     - control and status

7. Units
========

.. include:: units/frontend.rst
.. include:: units/burst_seq.rst
.. include:: units/timing.rst
.. include:: units/stokes.rst
.. include:: units/freq.rst
.. include:: units/mimo.rst
.. include:: units/tap_update.rst
.. include:: units/carrier.rst
.. include:: units/demapper.rst
.. include:: units/monitor.rst
.. include:: units/regfile.rst
