=====================================
Ostuni-DSP Unit Testbench Plan
=====================================

1. Testbenches
==============

The frequency estimator, the Stokes estimator, the tap update and carrier
recovery each have a testbench of their own in ``dv/unit``. Every bench
instantiates one unit with its interfaces, drives it from a stimulus that a
Python script writes at build time or from the bench's own channel model,
and logs every cycle of its ports. A Python checker, written from the unit's
section of the microarchitecture specification, compares the log with a
reference and prints one line per failed check and a pass and fail count.
Every bench is built at P = 8 and P = 64 from the same sources in Verilator
5.052 with assertions on and random initial state.

The benches are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Stimulus
     - Reference
   * - ``test-unit-freq``
     - ``osd_freq``
     - ``osd_freq_ref.py gen``, equalizer output windows
     - fixed-point periodogram chain, NCO, frequency register
   * - ``test-unit-stokes``
     - ``osd_stokes``
     - C reference model over DPI-C
     - NumPy ``eigh`` on the captured moments
   * - ``test-unit-tap-update``
     - ``osd_tap_update``
     - bench with an equalizer model and a behavioural error path
     - seed, trial, gradient and re-seed rules
   * - ``test-unit-carrier``
     - ``osd_carrier``
     - ``osd_carrier_ref.py gen``, derotated equalizer output
     - frame sync, framing, phase, quadrant, noise, errors

2. Frequency estimator
======================

2.1 Stimulus
------------

Each case is one burst window of 48 + 1 + ceil(34 / P) cycles on ``eq``,
preceded by a handover 20 cycles before window cycle 0 and three valid guard
cycles that continue the signal. Both polarizations carry the preamble
sequences at unit power (1.0 = 512) and random QPSK after them, turned by
the offset f in turns per symbol, with a random start phase and complex
Gaussian noise at Es/N0 of 7 dB unless stated. The offsets are those of the
product build (25.6 GBaud) and are kept in turns per symbol at P = 8.

The cases are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Offset
     - Purpose
   * - ``zero``, ``offset_*``
     - 0, +/-1 and +/-2 GHz
     - search inside the range
   * - ``beyond_*``
     - +/-2.05 GHz
     - candidates past +/-I_C / G_C
   * - ``edge_clean_*``
     - +/-2 and +/-2.05 GHz, no noise
     - coarse and fine grid edges
   * - ``clean_off_grid``, ``full_scale``
     - off the grid, no noise, amplitude 1 and 3.9
     - rounding and saturation of the fourth powers
   * - ``zero_input``
     - all-zero window
     - every candidate ties
   * - ``quiet``
     - 1.4 GHz at amplitude 0.25
     - small lag sums and the common shift of the search inputs
   * - ``dgd_*``
     - 0, +/-1, +/-2, +/-2.05 and -1.55 GHz
     - each output 0.6 of symbol k of its own polarization and 0.6 of
       symbol k + 1 of the other
   * - ``skew_*``
     - +0.7, -1.8 GHz
     - output Y one symbol ahead of output X
   * - ``random_*``
     - uniform in +/-2 GHz
     - off-grid offsets
   * - ``trial_window``
     - -0.37 GHz, 1.5 GHz from window cycle 9
     - trial cycles with full-scale data 14 cycles ahead, window limits
   * - ``trial_adjacent``, ``idle_adjacent``
     - 1.3 and -1.7 GHz
     - trial cycles or an invalid cycle right before window cycle 0
   * - ``prior*``
     - 0.5 GHz
     - prior enabled and valid, enabled and not valid, valid and disabled
   * - ``track*``
     - 0.8 and +/-2 GHz
     - feedback of the window epoch, of an older epoch, before the
       estimate, with tracking off, and into saturation
   * - ``reset_mid``, ``after_reset``
     - 0.9 and -0.6 GHz
     - reset for three cycles from window cycle 5, then a normal window

2.2 Checks
----------

The checks are listed in the following table. The estimate is compared
bit-exactly because the fixed-point chain of the search is fully specified.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - estimate
     - ``evt.frq_value`` one cycle after window cycle ``T_NCO_VALID`` on
       ``eq`` equals the chain of the specification, computed over window
       cycles ``T_FRQ_FIRST`` to ``T_FRQ_LAST`` with the history taken from
       the valid cycles before them that are not trial cycles
   * - chain on the grid
     - for noiseless cases at unit power, the chain's estimate is the grid
       point nearest the true offset
   * - ``evt.frq_valid``
     - one pulse per window, with window cycle ``T_NCO_VALID`` on ``eq``
   * - prior
     - ``evt.frq_value`` shows the prior two cycles after window cycle 0
   * - feedback
     - ``evt.frq_value`` four cycles after each ``ffb`` pulse equals the
       estimate plus every accepted ``delta / 2^freq_track_shift``,
       saturated, with pulses of another epoch, pulses before the estimate
       and pulses with tracking off dropped
   * - ``out`` and ``rot``
     - ``out.valid`` and ``out.sb`` are those of ``eq`` 5 cycles earlier,
       except that trial cycles leave with ``out.valid`` low
   * - NCO
     - every lane bit-exact against the quarter-wave NCO model, and
       ``rot.phase``, ``rot.freq`` exact, up to the first accepted feedback
       pulse of the window
   * - phase continuity
     - every cycle, the ``rot.phase`` step equals P ``rot.freq`` within
       P / 64 + 2 LSB
   * - ``rot.step_valid``
     - low on window cycles 0 to ``T_NCO_VALID`` - 1, high from then on
   * - reset
     - no ``evt.frq_valid`` for the window cut by the reset, and every check
       above on the next window

The report also prints, for each case, the true offset, the
double-precision periodogram on the same grid, the fixed-point estimate and
the unit's estimate. These figures are not checked against the truth for
noisy cases, because the search itself misses at 7 dB with strong
crosstalk. With the crosstalk above, the estimate is off by more than one
fine step in all 8 cases at both sizes, and so is the double-precision
search.

The frequency register is written at the end of the cycle that the
specification names, so the prior shows on ``evt.frq_value`` two cycles
after window cycle 0 and the estimate one cycle after ``evt.frq_valid``.
The unit's section gives no reset behaviour, so the reset case checks only
that the cut window gives no estimate and leaves no trace in the next one.
The drop of an estimate by a later window is not covered, because a legal
window is longer than ``T_NCO_VALID`` cycles.

3. Tap update
=============

The bench models the equalizer at the input shift of each window. The
shift of a window is the last ``trial.shift`` that the unit decided before
the window's cycle 0 reached the model, and every equalizer output carries
it in ``sb.shift``. Replay outputs carry the epoch of the trial load, and
the handover seed of the same burst is loaded with the last of them. The
additions to the earlier cases are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``trial_plus``, ``trial_zero``
     - ``trial.seed_valid`` 11 cycles before the handover while the errors
       of the previous burst are still in flight, then four replay outputs
       on ``eq`` with ``sb.trial`` set, whose radius spread favours shift h
       or shift 0
     - trial taps on ``taps.load`` 3 cycles after the seed with the next
       epoch and the exact seed taps, no write until the handover load,
       ``trial.decided`` once, 5 cycles after the last replay output (seed +
       20), with the shift of the smaller sum
   * - ``trial_tie``
     - both halves with the same data
     - shift 0
   * - ``trial_lanes``
     - lanes outside the decision set of the better half at 5.6 times unit
       radius, low-confidence trial seed
     - shift h, identity trial seed
   * - ``cma_sched``
     - ``cma_fast_shift`` 5 for 8 window cycles, then ``cma_shift`` 8
     - every step bit-exact with the step of its window cycle
   * - ``reseed_shift``
     - trial decided at shift +1, singular taps, re-seed enabled
     - a re-seed in a window at shift +1, and every later step at that
       shift within the range left by the re-seed

Every tap write of every case is checked bit-exactly. The checker tracks
the 24-bit accumulators from each seed or trial load and applies the
increment of the accepted source ``TAP_GRAD_LAT`` cycles earlier, built
from the logged equalizer lanes or errors and the logged input samples.
After a re-seed the bits below the tap LSB are not visible, so the checker
keeps both ends of their range and accepts a tap within it. Stale errors
of the previous epoch are injected after the handover of each ``seed``
burst and of ``trial_zero``, and the previous burst's own errors cross
each trial load.

Every re-seed load is also checked against the matching rule. The checker
rebuilds the stored DC response from the last healthy taps of the epoch
that are at least 30 cycles older than the load, takes the source matrix
from the burst's confident estimate or its handover seed, and applies the
row exchange. The phase of each loaded row must lie within 0.03 degrees of
arg(c conj(P0)), widened by one LSB of the turned matrix and one of each
tap (about 0.05 degrees in total).

The 16QAM cases are listed in the following table. The bench sends 16QAM
symbols (levels +/-162 and +/-486) from window cycle 32 of a burst whose
handover carries ``sb.fmt`` = 1, and its error path returns the nearest
16QAM point. The checker picks the accepted source of every cycle from the
source table of the unit's section, with the format of the last handover
load, the radius-directed stop and the controls of the cycle. The
radius-directed error and its ring are computed from the logged lanes, so
every step of these bursts is also checked bit-exactly. Stale errors carry
the epoch before the current one and a window cycle past the gate, and they
fill every free error slot from equalizer window cycle 9 until the burst's
own errors arrive. From window cycle 40 + ``rde_cycles`` on, the error of
every window cycle n with n mod 16 = 5 is left out and its slot gets a
stale error, so those equalizer cycles show whether the radius-directed
source has stopped.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``qam_handoff``
     - tilted seed, ``rde_shift`` 8, ``dd16_shift`` 9, ``rde_cycles`` 8,
       errors of every cycle from 32 returned 29 cycles after ``eq``
     - CMA below window cycle 32, radius-directed from 32, the errors of
       cycles 32 to 39 refused, the first error taken from cycle 40 and no
       radius-directed step after it (no write 8 cycles after a left-out
       error), ``tap_dd`` with its write, all three rings met, crosstalk at
       most -20 dB at the burst end
   * - ``qam_gap``
     - ``rde_shift`` 7, ``dd16_shift`` 10, ``rde_cycles`` 20, no errors
       below cycle 52, so stale errors run up to the second hand-off
     - as ``qam_handoff``, with the first error taken from cycle 52
   * - ``qam_rde_only``
     - ``dd_enable`` low, errors returned
     - radius-directed up to the last window cycle, no error taken,
       ``tap_dd`` low
   * - ``qpsk_after_qam``
     - QPSK burst right behind ``qam_rde_only``
     - errors taken from window cycle 32, no radius-directed step

A re-seed restarts the hand-off from the window cycle c_r of the last active
equalizer output of the burst up to the re-seed load. The checker clears the
radius-directed stop at that load and refuses 16QAM errors below
max(32, c_r) + ``rde_cycles``. Both re-seed cases return errors that pull
output Y onto X until the taps turn singular, and the nearest 16QAM point
after the re-seed. The errors of the seven equalizer cycles from the load
are left out, and their slots get stale errors of the epoch before the load
with a window cycle 4 past the new gate. The gaps of every sixteenth cycle
start 8 cycles past the new gate. The cases are listed in the following
table.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``qam_reseed``
     - tilted seed, ``rde_shift`` 9, ``dd16_shift`` 10, ``rde_cycles`` 16,
       re-seed enabled, one confident payload estimate
     - one re-seed after the first error taken, radius-directed steps from
       the first output on the new taps, new errors on both sides of the
       gate with those below it refused, the first error taken at the gate,
       and no radius-directed step after it
   * - ``qam_reseed_long``
     - as ``qam_reseed`` with ``rde_cycles`` 200 and 450 cycles, so the new
       gate lies past the last window cycle
     - radius-directed steps up to the last output of the burst, no error
       taken after the load, ``tap_dd`` held high

4. Carrier recovery
===================

The additions to the earlier cases are listed in the following table. The
frame-sync reference evaluates every candidate of both orders and three
skews, the runner-up at two or more symbols from the winner, and both
acceptance rules.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``skew``
     - one equalizer output one symbol early, at offsets 0, 5, -16, +16, 9,
       both orders
     - sync by the rule, the skew found, both polarizations of payload
       symbol n in the same slot, ``car_skew`` naming the delayed output
       polarization, errors referring to the equalizer lane that produced
       them, noise estimate from each output's own position
   * - ``line``
     - binary phase on the diagonal from each polarization's preamble bits
     - no lock from window cycle 1 to the burst end
   * - ``point``
     - constant preamble symbol
     - no lock
   * - ``corrupt``
     - 75% of the preamble symbols replaced, ``sync_min`` 0x6000
     - SYNC_FAIL, zero flag from window cycle ``T_NCO_VALID``, no lock

4.1 16QAM bursts
----------------

The 16QAM bursts carry the QPSK preamble and pilots and a 16QAM payload
(interface specification, section 5.1), with ``sb.fmt`` set in every window
cycle and ``bps_half`` at its reset value 6 unless stated. Each burst ends
at ``q0 + L P``, so most of them end inside a cycle and several inside a
sub-block. At P = 64 some bursts place the pilots on gradient lanes. The
cases are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``qam``
     - offsets 3, -6 and 13, both orders, Es/N0 22 dB, 500 kHz linewidth
   * - ``qam_phase``
     - frequency ramp from +/-1e-3 to -/+1e-3 turn per symbol over the
       burst, 500 kHz linewidth, Es/N0 24 dB
   * - ``qam_window``
     - ``bps_half`` 2 and 15 (the latter limited to P / 4 at P = 8)
   * - ``qam_slip``
     - quarter-turn step on equalizer output X at payload symbol 300, no
       phase noise
   * - ``sync``
     - a QPSK burst after the 16QAM bursts
   * - ``qam_skew``
     - one equalizer output a symbol early (X at offset 4, Y at offset -9
       in the swapped order), so the outputs class their positions apart

The reference runs the blind phase search of the unit's section bit-exactly
on the logged input of each output, with the symbol class taken from the
output's own position. The applied phase of a sub-block is measured as the
angle of ``u / z`` on its symbols. The checks that are added for the 16QAM
bursts are given in the following table.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - search phase
     - every sub-block from window cycle 32 applies the reference's
       ``k_b / 64`` turn, modulo a quarter turn, within 0.002 turn
   * - burst end
     - the same for the sub-blocks whose window reaches past the burst end
   * - switch
     - the applied step from the last sub-block of window cycle 31 to the
       first of window cycle 32 is within 1/32 turn of the channel step
   * - phase continuity
     - applied phase within 1/32 turn of the channel phase, one phase per
       sub-block and steps within 1/32 turn of the channel steps, as for
       QPSK
   * - hard decisions
     - nearest 16QAM point on data symbols and quadrant on pilots and
       preamble, at most 2 SER n + 3 errors, with SER the square 16QAM rate
       at the burst's Es/N0
   * - ``err``
     - 16QAM decision at data positions and QPSK decision at pilot and
       preamble positions, within 4 LSB + 2% as for QPSK, and each class
       present where the gradient lanes meet it
   * - slip
     - one ``car_slip`` pulse and decision errors only between the step and
       its correction
   * - ``ffb``
     - exact from window cycle 33, as the reference's wrapped search steps
       of both outputs summed, halved, multiplied by 64 / P and shifted
       right by ``freq_fb_shift``
   * - ``ffb`` mean
     - for ``qam_phase``, within 10% + 3 LSB of the channel's mean residual
       frequency, widened by 1/16 turn over the run because the ramp leaves
       a mean that is small against the phase error at the two ends

Symbols within 2 LSB of a 16QAM decision boundary are left out of the
``err`` check, because the unit's decision on them depends on rounding
inside the derotation.

5. Running
==========

Each target builds both sizes into ``build/unit_<unit>/p8`` and
``build/unit_<unit>/p64`` and runs the checker. The RTL folder is taken from
``FRQ_SRC``, ``TAP_SRC`` and ``CAR_SRC`` (``rtl`` by default), so a copy of
a unit's RTL can be run with the same bench. ``TAP_GRAD_LAT`` gives the tap
update's cycles from an accepted source to its tap write (8 by default).

6. Results
==========

The results below were measured at seed 1. Carrier recovery and the tap
update ran on copies of the unit RTL of the current specification, which
includes the 16QAM paths of both units and the gate that a re-seed sets for
16QAM errors. The frequency estimator row is the
earlier result and was not run again with these additions. The results are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Target
     - P = 8
     - P = 64
   * - ``test-unit-freq``
     - 307 passed, 0 failed
     - 307 passed, 0 failed
   * - ``test-unit-carrier``
     - 2335 passed, 0 failed
     - 1039 passed, 0 failed
   * - ``test-unit-tap-update``
     - 362 passed, 0 failed
     - 359 passed, 0 failed

On the QPSK-only design of the two units every QPSK group still passes,
and only the 16QAM groups fail. The counts are given in the following
table.

.. list-table::
   :header-rows: 1

   * - Target
     - P = 8
     - P = 64
   * - ``test-unit-carrier``
     - 2262 passed, 73 failed
     - 973 passed, 66 failed
   * - ``test-unit-tap-update``
     - 309 passed, 8 failed
     - 306 passed, 8 failed

The carrier recovery failures are the search phase, the phase against the
channel, ``err``, ``ffb``, slip pulses and the hard decisions of the 16QAM
bursts. The
tap update failures are the steps of the radius-directed and 16QAM
decision-directed sources and ``tap_dd``, which rises with the first error
of window cycle 32. These counts were taken before the re-seed cases were
added and were not measured again.

On the tap update of the earlier rule, in which a re-seed keeps the
radius-directed stop and the gate at 32 + ``rde_cycles``, every group but
the two re-seed cases passes. The run gives 357 passed and 5 failed at
P = 8 and 354 passed and 5 failed at P = 64. The failures are the
radius-directed steps missing after the load, the steps of errors taken
below the new gate, and in ``qam_reseed_long`` tap writes without an
accepted source.
