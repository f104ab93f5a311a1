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
   * - DGD estimate (``pmd_tau``)
     - 8
     - unsigned symbols, LSB = 2^-8 symbol, 0 to 128 (half a symbol)
   * - Principal state (``pmd_p1`` to ``pmd_p3``)
     - 16
     - signed unit Stokes vector, 1.0 = 16384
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
     - phase at t0 + 40 (``T_CLK_DONE``), stored with the group-delay step
       in the next cycle
   * - First-order PMD estimate (``acq.pmd_valid``)
     - timing
     - t0 + 42 to t0 + 69 on the clock estimate's CORDIC (a cycle earlier at
       P = 8)
     - t0 + 70 (``T_PMD_DONE``)
   * - Jacobi sweeps, normal, inverse Jones matrix, confidence, PDL
     - stokes
     - shared solver
     - t0 + 150 (``T_STK_DONE``)
   * - Snapshot of the preamble (``T_SNAP_FIRST``, ``SNAP_CYCLES``)
     - burst_seq
     - t0 + 4 and t0 + 5
     - t0 + 6
   * - Rotation pair at the stored offset (``trial.prepare``)
     - burst_seq, tap_update
     - t0 + 128 (``T_TRIAL_PREPARE``) to t0 + 134
     - t0 + 135
   * - Trial start (``trial.start``) and trial taps
     - burst_seq, tap_update
     - t0 + 136 (``T_TRIAL_START``) to t0 + 150
     - t0 + 150
   * - Snapshot interpolation through gain and Farrow, held in timing
     - burst_seq, timing
     - t0 + 137 and t0 + 138 on the delay-line bus
     - t0 + 151
   * - Context freed, results in the handover register
     - burst_seq
     -
     - t0 + 150
   * - Replay at both halves on the two trial tap sets
     - tap_update, timing, mimo
     - t0 + 150 to t0 + 153 at the equalizer input
     - t0 + 162 on ``eq``
   * - Both full seeds (``trial.seed_valid``)
     - burst_seq, tap_update
     - t0 + 151 (``T_TRIAL_SEED``) to t0 + 165
     - t0 + 165
   * - Half-symbol decision (``trial.decided``)
     - tap_update
     -
     - t0 + 169 (``T_TRIAL_DECIDE``)
   * - Handover with window cycle 0 at the delay-line output
     - burst_seq
     -
     - window cycle 0
   * - Chosen full seed loaded (``HOV_SEED_LAT``)
     - tap_update
     -
     - window cycle 0 at the equalizer input (t0 + 171 to t0 + 173)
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
near half a symbol of DGD its tie-break fades. The PMD estimate shares the
ambiguity, because the reading at the clock phase + T/2 belongs to -Omega.
The half is therefore chosen by passing a snapshot of the preamble through
the equalizer at both half-symbol positions, shift 0 with the PMD filter of
Omega and shift h with that of -Omega, before the burst reaches the
equalizer. The trial taps hold no Stokes matrix, so the trial waits only
for the held snapshot and for the equalizer to be free of the previous
burst. Every step runs at a fixed cycle after t0, so one trial is in flight
at a time and it always ends before the next burst's trial starts (legal
starts are at least 76 cycles apart). Window cycle 0 (w0 below) lies at
t0 - 2 at P = 8, and at t0 - 1 or t0 at P = 64, depending on the sub-block
of the placed start. The steps are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Unit
   * - t0 + 4, t0 + 5
     - live cycles copied into the context's snapshot buffer
       (``T_SNAP_FIRST``, ``SNAP_CYCLES``)
     - burst_seq
   * - t0 + 128
     - ``trial.prepare`` with the stored offset, principal state and DGD
       (``T_TRIAL_PREPARE``), rotation pair formed by t0 + 134
     - burst_seq, tap_update
   * - t0 + 136
     - ``trial.start`` with the burst's principal state and DGD
       (``T_TRIAL_START``), trial job started, re-seeds of the previous
       burst ended
     - burst_seq, tap_update
   * - t0 + 137, t0 + 138
     - snapshot cycles 0 and 1 on the delay-line bus (``T_SNAP_INTERP``)
     - burst_seq
   * - t0 + 150
     - trial taps of both halves in the seed buffers
     - tap_update
   * - t0 + 150, t0 + 151
     - interpolated snapshot 0 and 1 on ``out`` at shift 0, kept in the hold
       register
     - timing
   * - t0 + 151
     - ``trial.seed_valid`` with the burst's seed matrix (``T_TRIAL_SEED``),
       full-seed job started
     - burst_seq, tap_update
   * - t0 + 152
     - trial taps of shift 0 loaded, epoch e + 1 (``TRIAL_LOAD_LAT``)
     - tap_update
   * - t0 + 152, t0 + 153
     - held snapshot 0 and 1 on ``out`` at shift h
     - timing
   * - t0 + 154
     - trial taps of shift h loaded, epoch e + 2
     - tap_update
   * - t0 + 159 to t0 + 162
     - replay outputs on ``eq``
     - mimo
   * - t0 + 165
     - both full seeds in the seed buffers
     - tap_update
   * - t0 + 169
     - ``trial.decided`` and ``trial.shift`` (``T_TRIAL_DECIDE``)
     - tap_update
   * - w0 + 160
     - handover, ``hov.valid`` with window cycle 0 on the delay-line bus
       (t0 + 158 to t0 + 160)
     - burst_seq
   * - w0 + 172
     - chosen full seed selected (t0 + 170 to t0 + 172)
     - tap_update
   * - w0 + 173
     - chosen full seed loaded, epoch e + 3 (``HOV_SEED_LAT`` after
       ``hov.valid``), window cycle 0 at the equalizer input
       (t0 + 171 to t0 + 173)
     - tap_update, timing
   * - w0 + 175
     - window cycle 0 in the equalizer's window stage, shift applied
       (t0 + 173 to t0 + 175)
     - mimo

The decision therefore precedes window cycle 0 at the equalizer input by 2
cycles at P = 8 and by 3 or 4 cycles at P = 64, and the window stage by 4
to 6 cycles. It precedes the choice of the full seed by 1 to 3 cycles.

Snapshot. When an acquisition context is allocated, the sequencer copies
live cycles t0 + 4 and t0 + 5 into that context's snapshot buffer, both
polarizations and all 2P samples. There are two buffers, one per context,
behind ``osd_ram_1p``.

Trial start. At t0 + 136 the sequencer pulses ``trial.start`` with
``pmd_tau``, ``pmd_p1`` to ``pmd_p3`` and ``pmd_weak`` of the burst, taken
from its context or the handover register as the handover will carry them.
The pulse is given when ``trial_enable`` is set, the previous window has
left the delay line by t0 + 135, and the burst is still found. The tap
update builds the taps a[j] I + d[j] (p . sigma) and a[j] I - d[j] (p .
sigma), convolved with the pre-compensation, into its two seed buffers
(tap update, 7.7.2).

Stored offset. At t0 + 128 the sequencer pulses ``trial.prepare`` with the
ONU context's stored offset, valid when the entry is valid and
``offset_seed_enable`` is set, and with the PMD fields. The tap update forms
one rotation pair (cos theta, sin theta), theta = pi f tau, by t0 + 134 and
turns the filter pair of every seed of the burst by it, so the trial and
full seeds of both halves are centred on the burst's offset (tap update,
7.7.2). The clock phase on ``trial.clk_phase`` and at the handover already
holds the group delay of the pre-compensation at that offset, added by the
sequencer when the clock line is judged (burst sequencer, 7.2.2).

Interpolation and replay. At t0 + 137 and t0 + 138 the sequencer places the
two snapshot cycles on the delay-line bus, with ``valid`` high, ``sb.trial``
set, ``sb.active`` clear and ``sb.cycle`` the snapshot index 0 or 1. The
burst's gain and clock phase are on ``trial.gain`` and ``trial.clk_phase``.
The delay-line data of those two cycles is dropped. Consecutive legal
starts leave the previous window's last cycle on the delay-line bus by
t0 + 135, so t0 + 136 to t0 + 140 hold no window cycle. The timing unit
interpolates the two cycles with ``trial.gain`` and the offset o = 2 tau of
``trial.clk_phase``, without tracking. They leave ``out`` at t0 + 150 and
t0 + 151 as trial cycles with ``sb.shift`` = 0 and are kept in a hold
register, and the held cycles leave again at t0 + 152 and t0 + 153 with
``sb.shift`` = h. Here h = +1 when o < 1 sample and h = -1 otherwise, so
o + h stays in [0, 2) and the latency of 8.3 of the interface
specification does not depend on the choice. Replay cycles have ``valid``
high, ``sb.trial`` set, ``sb.active`` clear and ``sb.cycle`` the snapshot
index.

Two tap sets. The equalizer applies a set loaded up to two cycles after
its input cycle (7.6). The shift 0 set is loaded at t0 + 152, which is
after the previous window's last input cycle (t0 + 148) plus two, and the
shift h set at t0 + 154, so t0 + 150 and t0 + 151 run on the first and
t0 + 152 and t0 + 153 on the second. Each load advances the epoch, and a
write carrying an older epoch is dropped.

Equalizer. A trial cycle is filtered at its own ``sb.shift``: output lane l
is the sum over k of h[k] x[2 l + 4 - k + shift]. The equalizer window
therefore reaches five samples into the previous and next cycles. Every
output cycle carries in ``sb.shift`` the shift that produced it.

Decision. For each replay output that carries the epoch of the load for its
shift, the tap update takes every lane l with l >= 3 for snapshot 0 and
l <= P - 5 for snapshot 1, where the Farrow and equalizer windows lie
inside the snapshot. It sums d = abs(abs(y_x)^2 + abs(y_y)^2 - 2^19) over
those lanes (y in symbol codes, 1.0 = 512), giving D_0 for the two cycles
at shift 0 and D_h for the two at shift h. The output power summed over
both polarizations is unchanged by the unitary J^-1 that the trial taps
leave out. The burst's shift is h when D_h < D_0 and 0 otherwise. It is
given on ``trial.shift`` with a one-cycle ``trial.decided`` pulse at
t0 + 169 (``T_TRIAL_DECIDE``).

Full seeds and handover. At t0 + 151 the sequencer pulses
``trial.seed_valid`` with the burst's seed matrix (``a``, ``b``,
``confident``) and again its PMD fields, all as the handover will carry
them. The pulse is given for every burst still found with its Stokes result,
whether the trial runs or not. The tap update builds J^-1 with the filter
of Omega into the plus buffer and with that of -Omega into the minus buffer
by t0 + 165. The handover loads the minus buffer when the burst's decision
is h and the plus buffer otherwise, 13 cycles after ``hov.valid``
(``HOV_SEED_LAT``), in the cycle in which window cycle 0 reaches the
equalizer input.

Use of the decision. The equalizer keeps a decision pending for at most
``TRIAL_HOLD`` = 8 cycles. The window whose cycle 0 reaches the window stage
in that time runs at the pending shift for all its cycles, and a window that
finds no pending decision runs at shift 0. A pending decision that meets no
window cycle 0 is dropped, so it can never reach a later burst. The tap
update builds its gradients at the shift the equalizer applied, and a
mid-burst re-seed keeps it together with the burst's Omega (tap update,
7.7.6). The report's ``clk_phase`` is the handover phase plus shift / 2
symbol, with the shift the equalizer applied, which reaches the monitor in
``sb.shift`` on the main path.

Seed epochs. With e the epoch of the previous burst's last load, the trial
loads carry e + 1 (shift 0) and e + 2 (shift h), the handover load e + 3,
and every re-seed of the burst one more. Decision-directed and CMA steps of
the previous burst that land after t0 + 152 are therefore dropped. The
trial start at t0 + 136 (or, without a trial, the full-seed request or the
handover) ends the previous burst's time for the re-seed rule and aborts a
re-seed in progress, and a re-seed whose epoch has passed is not loaded, so
no re-seed of the previous burst is loaded after it. Its gradient steps are
still written until the first trial load.

Isolation. Trial cycles never leave the NCO, so no carrier, monitor or LLR
logic sees them. A burst without a trial (``trial_enable`` clear, or the
previous window late) has no trial loads and no decision, runs at shift 0,
and its seed carries no PMD filter, because the half of its clock phase was
not checked. The handover takes the buffer by the equalizer's own rule for
the pending decision, so the seed and the applied shift always agree.

Trial port. The signals of ``osd_trial_if`` are listed in the following
table. The PMD fields have the formats of the handover (``osd_acq_t``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Valid
     - Content
   * - ``gain``, ``clk_phase``
     - burst_seq
     - while ``dly.sb.trial`` is set
     - gain and clock phase for the snapshot interpolation
   * - ``prepare``
     - burst_seq
     - one-cycle pulse at t0 + 128
     - rotation pair of the burst requested
   * - ``offset``, ``offset_valid``
     - burst_seq
     - with ``prepare``
     - stored offset of the ONU context for the seed, format of ``freq``
       in ``osd_ctx_t``, valid only with ``offset_seed_enable``
   * - ``start``
     - burst_seq
     - one-cycle pulse at t0 + 136
     - trial of the burst starts
   * - ``pmd_tau``, ``pmd_p1``, ``pmd_p2``, ``pmd_p3``, ``pmd_weak``
     - burst_seq
     - from ``prepare`` to ``seed_valid``
     - DGD, principal state and weak-line flag of the burst
   * - ``seed_valid``
     - burst_seq
     - one-cycle pulse at t0 + 151
     - full seeds of the burst requested
   * - ``a_re``, ``a_im``, ``b_re``, ``b_im``, ``confident``
     - burst_seq
     - with ``seed_valid``
     - seed matrix of the burst
   * - ``decided``, ``shift``
     - tap_update
     - one-cycle pulse at t0 + 169
     - half-symbol decision, 0 or h

Reset. A reset clears the hold register, the pending replay, the trial
loads in progress and the pending decision. The delay line delivers nothing
that was written before the reset (7.2.4), so no window of a burst cut by
the reset reaches the main path.


4.2 Acquisition loss budget
---------------------------

The reference model attributes every lost burst to one cause by the rules
of the reference model's documentation (section 6.5). The budget below was
measured by ``make model-stats`` (20,000 DP-QPSK bursts at the acquisition
conditions, seed 1) and ``make model-dgd`` (1,000 bursts at half a symbol of
DGD with an even split, seed 2) at the register reset values, with the
first-order PMD estimate in the seed, the trial over the summed output
power, the loop delays of the tap update (14 and 38 cycles) and the PDL
step scale. The target is a total loss below 1%, with margin.
``model-stats`` meets it with 0.27 points of margin. At half a symbol with an even split the normal of the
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
     - 6.0%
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
     - 0.27%
     - 0.4%
     - 2.49%
   * - Total
     - 0.73% (99.27% acquired)
     - 6.4% (93.6% acquired)
     - 5.25% (94.75% acquired)

The PMD filter in the seed removes most of the frequency and slip losses,
because the fourth-power lag sums and the preamble CMA no longer start from
outputs that mix the two polarizations. In the worst DGD decile of
``model-stats`` 97.4% of the bursts are acquired, against 73.1% before. The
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
