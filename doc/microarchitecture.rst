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
   * - Context freed, results in the handover register
     - burst_seq
     -
     - t0 + 150
   * - Handover with window cycle 0 at the delay-line output
     - burst_seq
     -
     - window cycle 0
   * - Fourth-power frequency estimate at the equalizer output
     - freq
     - window cycles 1 to 8
     - applied from window cycle 24 (``T_NCO_VALID``)
   * - Frame sync and polarization order
     - carrier
     - from window cycle 0
     - before window cycle 24
   * - Quadrant and noise estimate
     - carrier
     - window cycles 24 to 27
     - before the payload
   * - Decision-directed tracking
     - tap_update, carrier
     - from the first payload symbol
     -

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
   * - Burst gain and Farrow interpolator
     - 9
   * - MIMO equalizer
     - 9
   * - NCO derotation
     - 5
   * - Carrier recovery, frame sync and ambiguity correction
     - 24
   * - Demapper and output register
     - 5
   * - Total
     - 220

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
