=====================
Design Review Results
=====================

1. Scope
========

The architecture was reviewed against the requirements before design work,
by working concrete cases through it: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the budgets of
the timeline and latency. A second review of the plan added the cases R-1
to R-3. The acquisition revision (half-symbol trial, periodogram frequency
search, CMA schedule) was reviewed again before its RTL, which added DR-12
to DR-15 from the architecture's own review and the cases R-4 to R-10. The
DP-16QAM payload path (blind phase search, radius-directed LMS, 16QAM
LLRs and EVM) was reviewed from its specification sections while its RTL
was being written, which added R-11 to R-17. The PMD seed revision (first-order PMD in
the seed, the trial without the Stokes matrix, verdict epochs) added DR-16 to
DR-18 from the architecture's own review, and its specification sections
were reviewed before their RTL, which added R-18 to R-25. The loop-stability
sections (decision-directed error at the raw carrier phase, PDL step scale,
verdict epochs) were reviewed while their RTL was tested, which added R-26
to R-31. Each row below gives the failing case, its severity, the fix taken
(or the reason for none) and the test or run that covers it. Test names are
those of the test plan in the verification document. A covering test that
has not passed yet is listed among the known issues of the README.

2. Findings
===========

The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A lag-1 fourth-power frequency estimate over window cycles 1 to 8 at
       7 dB has about 175 MHz rms error, and Viterbi-Viterbi windows long
       enough for 7 dB then slip.
     - high
     - Lags 1, 2, 4, 8 and 16 were first accumulated together and unwrapped
       one against another, and one wrong step lost the burst. The estimate
       is now the peak of the fourth-power periodogram over eight lags
       (1, 4, 7, 10, 12, 14, 15 and 16), found on a coarse and a fine grid
       (frequency section).
     - ``make model-stats`` (20,000 model bursts at 7 dB, estimate error
       distribution); top-level test ``acquisition`` (``make test-acq``)
   * - DR-2
     - The same estimator on a seed-only equalizer sees 16% ISI from 20 km
       of dispersion and up to 18% crosstalk from half-symbol DGD.
     - high
     - The seed convolves the inverse Jones matrix with the programmable
       pre-compensation, which holds the dispersion compensation and the
       matched filter. DGD crosstalk stays and is a stated risk.
     - ``make model-dgd`` (1,000 model bursts at half-symbol DGD, even
       split) and the worst-DGD-decile line of ``make model-stats``. Both show
       that half-symbol DGD still defeats the estimate (README known issues)
   * - DR-3
     - Gain applied in the front end acts about 12 cycles after t0, so the
       first preamble cycles reach the equalizer up to 10 dB hot and CMA
       diverges.
     - high
     - The gain is measured live and applied at the delay-line output, so
       the whole burst leaves at the settled gain.
     - top-level test ``gain`` (+10 dB and -10 dB against the context gain,
       20 dB step, first preamble symbol's gain)
   * - DR-4
     - The frequency estimate cannot reach the NCO by window cycle 20.
     - medium
     - The NCO step is valid from window cycle 28 since the periodogram
       search (DR-13), and carrier recovery takes quadrant and noise over
       window cycles 28 and 29.
     - assertion in the frequency estimator's checker on the cycle at which
       the step becomes valid, in every top-level test
   * - DR-5
     - At minimum spacing with placement errors of +16 and -16 symbols,
       starts are 159 cycles apart (156 at P = 8), and a context freed at
       t0 + 160 leaves none for the third burst.
     - high
     - Contexts are freed when the solver delivers (by t0 + 150), results
       wait in a handover register, and the solver's initiation interval is
       at most 76 cycles.
     - top-level test ``min_spacing`` at P = 64 and P = 8; sequencer
       assertion that legal spacing never finds both contexts busy
   * - DR-6
     - Three Jacobi sweeps at 12 CORDIC iterations finish near t0 + 196, and
       8 iterations leave more than 0.5 degrees of residue.
     - high
     - Sweeps 1 and 2 use about 6 iterations and sweep 3 and the angle chain
       about 12. The Stokes window is t0 + 2 to t0 + 16, delivery by
       t0 + 150.
     - Stokes unit testbench against NumPy's eigh, reduced-precision sweeps
       included; delivery-cycle assertion in the Stokes checker
   * - DR-7
     - A payload Stokes job admitted just before an unannounced burst start
       delays that burst's preamble solve past handover.
     - high
     - A preamble job preempts a payload job, whose estimate is dropped.
     - Stokes unit testbench preemption case; assertion that every preamble
       job starts within its bound
   * - DR-8
     - DD gradients land about 40 cycles after their outputs while the guard
       is 32 cycles, so the last gradients of a burst land on the next
       burst's seed.
     - high
     - Every delayed update carries the seed epoch, which advances at
       handover and re-seed, and stale updates are dropped.
     - top-level tests ``min_spacing`` and ``same_onu`` (32-cycle guards,
       independent random polarizations); tap-update unit testbench (four
       back-to-back bursts with stale errors injected); tap-update assertion
       that no tap write carries a stale epoch
   * - DR-9
     - A re-seed from a payload Stokes estimate can swap X and Y and rotate
       each row's phase, and DD LMS reconverges on the swapped order.
     - high
     - The new seed is matched to the last healthy DC response in row order
       and phase, and the X and Y pilots confirm the order.
     - top-level test ``reseed``
   * - DR-10
     - A burst on time at a window edge, placed 16 symbols outside by the
       detector, is reported EARLY or MISSED.
     - high
     - Windows are judged in symbol time with 16 symbols of tolerance at
       both edges, and the overlap check uses the same tolerance.
     - top-level test ``window_edges`` (both edges, and 17 and 40 symbols
       outside)
   * - DR-11
     - The DD loop delay of about 40 cycles limits the loop gain, leaving a
       lag of 0.1 to 0.2 rad at 1 Mrad/s.
     - medium
     - The tap-update section states the loop gain, delay and lag and the
       reading of 1 Mrad/s.
     - top-level test ``tracking`` (``make test-tracking``, 1 Mrad/s at
       8 dB); it fails on DGD near half a symbol (README known issues)
   * - R-1
     - One late burst makes the next grant EARLY (the start is judged
       against it), and the next grant's own burst makes the grant after it
       EARLY, so every following burst is lost while grants are queued.
     - high
     - A start outside the head grant's window consumes no grant. A start
       before the window is only remembered, so a grant whose window closes
       with no start inside reports EARLY instead of MISSED.
     - top-level test ``late_chain``
   * - R-2
     - The clock line of abs(x)^2 + abs(y)^2 is proportional to
       cos(pi DGD / T) for every input polarization, because equal,
       independent X and Y always split evenly between the principal states.
       It vanishes at half-symbol DGD, so the context fallback never gets a
       good phase.
     - high
     - The clock line is measured on all four Stokes parameters. The phase
       is half the angle of C0^2 - C1^2 - C2^2 - C3^2, which is invariant to
       the polarization state and does not fade with DGD, and the sign of
       the C0 line resolves the half-symbol ambiguity.
     - the clock estimator's numerical check in the timing section (DGD up
       to half a symbol, every phase); ``make model-dgd``
   * - R-3
     - Without a matched filter the seed's output SNR is 3 dB below Es/N0,
       and the lag-by-lag unwrapping then fails in about 5% of bursts.
     - high
     - The pre-compensation taps hold the matched filter convolved with the
       dispersion compensation, so the estimate runs at the full SNR. The
       single spectral-peak search that was also suggested was not taken.
       The model statistics count the lag-unwrap failures that remain.
     - ``make model-stats`` (lag-unwrap failures counted)
   * - DR-12
     - The trial as first planned (snapshot read, gain and Farrow,
       equalizer at both positions, constant-modulus sums, decision) needs
       about 27 cycles after the seed at t0 + 150, but window cycle 0 enters
       the equalizer at t0 + 169, so the shift would land at window cycle 8.
     - high
     - The snapshot is interpolated at t0 + 137 and held in the timing unit,
       so only the equalizer pass and the decision follow the seed. The
       trial's taps advance the seed epoch. Every trial step is at a fixed
       cycle (microarchitecture 4.1).
     - tap-update assertion that ``trial.decided`` comes by
       ``T_TRIAL_DECIDE``; equalizer assertion that the decision is pending
       when window cycle 0 is in the window stage; top-level tests
       ``half_solver`` and ``half_spacing``
   * - DR-13
     - The periodogram search adds about 21 stages from the last lag sample
       to the NCO. With the NCO valid at window cycle 24 the lag sums would
       have to close by cycle 3.
     - high
     - The stage count is in the frequency section. The NCO is valid from
       window cycle 28 with lag sums over window cycles 1 to 7, and carrier
       recovery takes quadrant and noise over cycles 28 to 31, still on the
       preamble. The model runs with the same window.
     - frequency assertion on the NCO-valid cycle in every top-level test;
       frequency unit testbench; ``make model-stats``
   * - DR-14
     - A skewed-half burst rotated to an even split and re-seeded with a
       centred seed mixes adjacent symbols, and is lost to repeated
       re-seeds.
     - medium
     - A re-seed keeps the burst's shift and skew. The new seed is the last
       healthy tap set rotated by the change between the old and the new
       Stokes estimate, with centring on each path's tap energy as the
       fallback.
     - top-level test ``half_reseed``
   * - DR-15
     - A burst placed 16 symbols late on the skewed half puts the earlier
       polarization 17 symbols off, outside a +/-16-symbol search.
     - low
     - Frame sync searches +/-18 symbols for each polarization, and the
       window's spill cycle covers the extra symbol.
     - top-level test ``half_limits`` (both placement limits on the skewed
       half)
   * - R-4
     - With the trial's cycles counted from t0, window cycle 0 (t0 - 2 at
       P = 8) reaches the equalizer's window stage two cycles before the
       decision.
     - high
     - The timing main path is longer (``LAT_TIMING`` = 13, total latency
       224, the specification's limit), so window cycle 0 reaches the window
       stage at t0 + 173 at the earliest, after the decision's sums over
       every clean lane (the reference model showed that the 16 gradient
       lanes pick the wrong half too often at 7 dB). Cycles are stated
       against t0 and against window cycle 0.
     - equalizer and tap-update deadline assertions; top-level test
       ``half_solver`` at P = 8 and P = 64
   * - R-5
     - A trial seed given as soon as the solver delivers (as early as
       t0 + 85 when the solver is idle) reloads the taps while the previous
       burst's window is still in the equalizer.
     - high
     - ``trial.seed_valid`` is given at exactly t0 + 151, when the previous
       window has left the equalizer's product stage.
     - sequencer assertion on the seed cycle; top-level test
       ``half_spacing`` (48-cycle bursts at 32-cycle guards)
   * - R-6
     - With a free choice of the interpolation cycle, two contexts share
       one hold register, and a short burst's snapshot overwrites the
       previous burst's before its replay.
     - high
     - The snapshot is always interpolated at t0 + 137 and t0 + 138 and
       replayed at t0 + 154 to t0 + 157. Legal starts are at least 76 cycles
       apart, so one trial is in flight at a time.
     - sequencer and timing assertions that trial cycles never meet a window
       cycle; top-level test ``half_spacing``
   * - R-7
     - The specification's timeline and the frequency section gave two
       different estimation windows and NCO-valid cycles.
     - medium
     - One set: window cycles 1 to 7, NCO valid at 28, quadrant and noise
       over 28 to 31.
     - frequency unit testbench; frequency assertion on the NCO-valid cycle
   * - R-8
     - A reset in mid-trial could leave window cycles of a cut burst in the
       delay line, which would then leave with no report.
     - medium
     - None needed. The delay line delivers nothing written before the
       reset (burst sequencer section), and the reset clears the hold
       register, the pending replay and the pending decision.
     - top-level tests ``half_reset`` and ``reset_mid``
   * - R-9
     - A tap write of the previous burst in the cycle of the trial load
       could win, so the replay would run on the old taps under the new
       epoch.
     - low
     - The trial load wins and a write with an older epoch is dropped.
     - tap-update assertion that no tap write carries a stale epoch;
       tap-update unit testbench trial cases
   * - R-10
     - For a burst whose polarizations are placed one symbol apart, nothing
       at the ports says which polarization was delayed, so the latency
       cannot be checked.
     - low
     - The report carries ``pol_skew``, and the latency refers to the
       polarization that was not delayed.
     - top-level test ``half_skew`` (latency check with ``pol_skew``)
   * - R-11
     - The decision-directed loop delay is 47 cycles (equalizer 9, carrier
       recovery and NCO 30, update 8), and PDL raises the low-pass mode gain
       of the half-symbol-spaced input from 2.0 to 2.66 at 3 dB. At
       ``dd16_shift`` 9 the loop gain exceeds the stability limit
       (0.033), so a long DP-16QAM burst diverges and re-seeds. The QPSK
       reset ``dd_shift`` 9 has the same fault.
     - high
     - The decision-directed error is taken at the raw carrier phase, ahead
       of frame alignment, pilot correction and the LLR stages, so the loop
       delay is 38 cycles (equalizer tap path 7, NCO 5, carrier recovery
       21, update 5) and the limit 0.0408. Every step is scaled by the
       burst's PDL estimate, so the mode gains do not rise with PDL up to
       4 dB. At the reset values the decision-directed margin of both
       formats is 1.31 at 3 dB PDL (tap update 7.7.4).
     - ``make test-pdl-long`` (``pdl_long_high``: 10 of 10 DP-QPSK bursts
       at 20 dB and 3 dB PDL hold with no re-seed, ``pdl_long16_high_rot``
       at 22 dB under rotation); ``test-tracking16``
   * - R-12
     - The radius-directed mode gain is 2 c4 times the input's eigenvalue
       ratio (1.75, and 2.33 at 3 dB PDL), not 2 c4. At ``rde_shift`` 8 the
       radius loop of a DP-16QAM payload with ``dd_enable`` low is unstable
       at 3 dB PDL.
     - high
     - ``rde_shift`` resets to 9, and the tap-update section gives the
       margins with the coloured input and the PDL factor. With the radius
       loop delay now 14 cycles, ``rde_shift`` 8 also keeps a margin above 1
       at 3 dB PDL.
     - tap-update unit cases ``qam_rde_only`` (steps only); top-level
       tests ``pdl_long16_cma`` and ``pdl_long_cma`` (``make
       test-pdl-long``, bursts of 4,095 cycles at 20 dB and 3 dB PDL with
       ``dd_enable`` low)
   * - R-13
     - At P = 8 the search window is capped at two sub-blocks on each side
       by the one cycle of look-ahead, whatever ``bps_half`` holds, and the
       reference model acquires far fewer DP-16QAM bursts with short
       windows.
     - medium
     - None in this release. The layout build's DP-16QAM acquisition is
       listed among the known issues.
     - ``qam_clean`` and ``qam_mixed`` at P = 8
   * - R-14
     - CMA on the preamble settles the signal gain below one in noise (0.95
       at 14 dB), and every DP-16QAM decision uses fixed levels, so the
       payload is decided at the wrong scale until decision-directed LMS has
       converged.
     - medium
     - None in this release. The loss (about 0.1 to 0.3 dB at BER 1e-3) is
       part of the DP-16QAM penalty listed among the known issues.
     - ``test-penalty16``
   * - R-15
     - The SNR bound of the estimate-bounds table cannot be met at the top of
       either format's Es/N0 range, because the receiver's effective SNR
       saturates near 17 dB at Es/N0 20 dB in the channel of the bounds.
     - medium
     - None. The bounds were stated before measurement and stay. The
       failing tests are listed among the known issues with the cause that
       the reference model attributes (ADC floor with the power spread, DGD
       convergence, dispersion, interpolator).
     - ``monitor_short``, ``qam_clean``
   * - R-16
     - After a re-seed in a DP-16QAM payload the radius-directed stop stays
       set, so the new seed runs decision-directed LMS straight away, from
       taps that have lost the DGD shape.
     - medium
     - A re-seed clears the stop, and decision-directed sources are taken
       again only from window cycle max(32, c_r) + ``rde_cycles``, with c_r
       the cycle of the re-seed.
     - tap-update unit case ``qam_reseed``
   * - R-17
     - With ``bps_half`` (or ``vv_half``) 0 the last sub-block of a burst
       has an empty window, so up to three payload symbols are derotated by
       phase 0.
     - low
     - None in the RTL. The register field states the minimum of 1 for a
       searched phase on the last symbols.
     - none, the setting lies outside the stated range
   * - DR-16
     - The trial as first revised waits for J^-1 at t0 + 150, then builds
       J^-1 (p . sigma), the PMD seed taps and the load before its replay, so
       the decision lands about twelve cycles after window cycle 0 enters
       the equalizer and the winning seed cannot be reloaded in time.
     - high
     - The trial taps hold no Stokes matrix. They are the PMD filter of
       Omega (shift 0) and of -Omega (shift h) convolved with the
       pre-compensation, built from ``trial.start`` at t0 + 136, and the
       score is the dispersion of the output power summed over both
       polarizations. Both full seeds are built from ``trial.seed_valid`` at
       t0 + 151, and the handover loads the one the decision chose
       (microarchitecture 4.1, tap update 7.7.2).
     - tap-update assertions that the decision precedes window cycle 0 and
       that the handover half agrees with the applied shift; top-level tests
       ``pmd_even``, ``pmd_solver``, ``half_spacing``, ``half_solver``;
       reference model trial scores at both sizes (reference model 7.12)
   * - DR-17
     - At half a symbol of DGD with an even split and +/-2 GHz, the seed
       leaves a rotation of 2 pi df tau and the pre-compensation moves the
       symbol centres by the group delay at the offset.
     - medium
     - Measured in the model first (reference model 7.13). A correction
       when the frequency estimate lands gains nothing, so the seed starts
       from the ONU context's stored offset when the entry is valid and
       ``offset_seed_enable`` (CTRL bit 10, clear at reset, R-32) is set. The
       sequencer adds the group delay ``gd_coef`` f of the new DISP_CFG to
       a measured clock phase at t0 + 41, so the trial and the
       interpolator see it (burst sequencer 7.2.2). At t0 + 128 it sends
       the offset with ``trial.prepare``, and the tap update forms one
       rotation pair (cos, sin of pi f tau) that turns the seed engine's
       filter pair for the trial taps and both full seeds, with no change
       to the timeline or the latency (tap update 7.7.2). The first burst
       of an ONU has no stored offset and keeps the loss, and the default
       top-level list runs with the bit clear. In the model, as
       the RTL computes it, DP-QPSK at DGD 0.5 with an even split goes from
       88.8% and 90.0% at +2 and -2 GHz to 95.0% and 96.0%, and DP-16QAM
       from 99.6% and 98.6% to 100%.
     - reference model runs of 7.13, modes 0 and 3 (tuning seed 113);
       tap-update PMD seed cases ``rot_*`` at +/-2 GHz, DGD 0 and 0.5,
       both signs of Omega, weak and without a valid offset, bit exact
       against the model (``make test-unit-tap-pmd``); model self-test of
       the rotated taps against exp(-/+j theta p . sigma); assertion
       ``a_prepare_before_start``; top-level tests ``same_onu`` and
       ``ctx_prior`` (stored offset and rotation in use, DISP_CFG at its
       reset value, so no group-delay step). The top-level test of a
       second burst of one ONU at +/-2 GHz and half a symbol of DGD, with
       ``program_group_delay``, is not written yet, and ``pmd_offset``
       sends first bursts only
   * - DR-18
     - A truncated 48-cycle burst followed at the tightest spacing raises
       the error power on its noise tail, and a divergence verdict on its
       last outputs re-seeds the next burst after its handover.
     - medium
     - Every verdict carries the seed epoch of the taps it judged, and only
       a verdict of the current epoch starts a re-seed. Detection stops at
       the burst's first truncated cycle, and a re-seed is not loaded when
       the epoch has changed since its verdict (tap update 7.7.6).
     - top-level tests ``stale_verdict`` and ``pmd_trunc``; tap-update
       assertions ``a_verdict_current`` and ``a_no_reseed_after_stale``;
       tap-update unit cases for truncation
   * - R-18
     - With ``trial_enable`` clear, a re-seed of one burst started in its
       tail is loaded in the next burst's window, because no trial start
       aborts it.
     - high
     - The next burst's ``trial.start``, ``trial.seed_valid`` or
       ``hov.valid`` aborts a re-seed in progress, and a re-seed whose epoch
       has passed is not loaded.
     - top-level test ``pmd_notrial``; assertion
       ``a_no_reseed_after_stale``
   * - R-19
     - A full-seed request at t0 + 151 would end the trial job whose loads
       at t0 + 152 and t0 + 154 are still pending, so no decision forms.
     - medium
     - A job ends at its last buffer write, and a completed job keeps its
       loads.
     - every top-level trial test (a cancelled trial load leaves no
       decision), for example ``pmd_even`` and ``half_even``; no unit case
       of the exact spacing
   * - R-20
     - A burst without a trial after one that decided h takes the minus
       buffer while the equalizer runs it at shift 0.
     - medium
     - The handover takes its buffer by the equalizer's rule for a pending
       decision, and the decision is cleared at every trial start and
       handover selection.
     - top-level test ``pmd_decided``; assertion ``a_handover_half``
   * - R-21
     - A low-confidence burst with table entry 0 has empty cross paths,
       whose energy centre defaults to +2, so a later re-seed moves them.
     - low
     - A path without energy is not moved.
     - top-level test ``pmd_lowconf`` (exercised; the burst ends in
       SYNC_FAIL, so the effect on its BER is not checked)
   * - R-22
     - A burst that got no decision takes the plus seed, which doubles the
       DGD when its clock phase is half a symbol off.
     - low
     - A burst without a trial start gets no PMD filter. A burst whose trial
       ran keeps the plus buffer when no decision came, stated as a limit.
     - top-level test ``pmd_notrial``; tap-update PMD seed cases
   * - R-23
     - Trial loads can come before the first handover after reset, which
       the reset text did not allow.
     - low
     - The reset text states the trial loads of the first burst.
     - top-level test ``pmd_reset_early``
   * - R-24
     - A Stokes result after t0 + 150 makes the handover build its own seed,
       so window cycles 0 and 1 pass on the previous burst's taps.
     - low
     - None. The case lies past the solver's deadline and is stated as a
       limit of the tap update.
     - none, not reachable from the ports at legal spacing
   * - R-25
     - A second start 50 cycles after the first drops the first burst's PMD
       estimate after its clock phase was judged, and ``T_PMD_DONE`` had two
       values.
     - low
     - An estimate starts from each clock result, a context without its own
       result hands over Omega = 0, and ``T_PMD_DONE`` is 70.
     - top-level test ``pmd_collide``; timing assertion that every start
       gets its result at ``T_PMD_DONE``
   * - R-26
     - The new assertion that a re-seed load follows its verdict used the
       latency of 21 cycles, while the seed engine of the PMD seed loads a
       re-seed 34 cycles after its verdict.
     - medium
     - The assertion uses 34 cycles, the latency of tap update 7.7.6.
     - every top-level test with a re-seed, with the checker bound
       (``reseed``, ``pmd_reseed``, ``half_reseed``); tap-update unit
       divergence cases
   * - R-27
     - One step scale for both principal states halves the gain of the
       weak state at 3 dB PDL, so a DP-16QAM burst at 15 dB under 1 Mrad/s
       rotation lags 0.091 rad on that state, which the loop model puts
       close to the point where 16QAM decisions fail.
     - medium
     - None in this revision. A scale per principal state, from the
       inverse of the PDL matrix built from the Stokes mean, was suggested
       and is not built. Listed among the known issues.
     - ``make test-pdl-long`` (``pdl_long16_rot``, listed)
   * - R-28
     - The carrier section gave the raw phase of the decision-directed error
       as four times its value, which would derotate by a wrong angle.
     - medium
     - Text corrected. The raw phase is taken in units of 2^-16 turn as the
       design does.
     - carrier unit testbench, decision-directed errors bit exact against
       its reference (``make test-unit-carrier``)
   * - R-29
     - The preamble CMA margin and growth were stated for an exact PDL
       estimate only (0.99, about 1%). With an estimate at the lower edge of
       its bound they are 0.86 to 0.90 and 9% to 14% over the 18 closed
       cycles.
     - low
     - Text corrected. A 3/4 step from window cycle 14 (margin 1.32) was
       measured in the model and loses acquisitions at 3 dB PDL, so the full
       step is kept and the margin below 1.25 is listed among the known
       issues.
     - reference model study 7.16 (tuning seeds 101 to 104 and 114)
   * - R-30
     - The PDL estimate was said to be read at the handover seed load, when
       ``hov.valid`` is already low.
     - low
     - Text corrected. The estimate is taken with ``hov.valid`` and used
       from the handover seed load.
     - tap-update unit cases of the PDL scale
   * - R-31
     - The sentence on the error-source pipeline put its products one cycle
       after the port, against the table's cycle 2.
     - low
     - Text corrected to the table.
     - tap-update unit bench (error steps 5 cycles after the port)
   * - R-32
     - ``offset_seed_enable`` reset to 1, while every burst may arrive with
       a new offset. A stored +2 GHz on a -2 GHz burst turns the seed the
       wrong way and moves the clock phase by -0.28 symbol from where it
       belongs, which is worse than no correction.
     - high
     - CTRL bit 10 resets to 0 (CTRL 000003DF), and the interface says
       when software should set it (section 11). A model run with a stale
       stored offset was added (reference model 7.13). The largest change
       between bursts at which the correction still gains was not
       measured.
     - ``registers`` (reset value); reference model 7.13 run with
       ``--stored-offset`` (tuning seed 113)
   * - R-33
     - A fallback clock phase is taken without the step, but the
       written-back phase holds the step only when the writing burst
       applied one, so a weak-line burst after an uncorrected one is
       sampled off by the group delay.
     - medium
     - None in this revision. Stated as a limit in interface section 11
       and listed among the known issues.
     - none
   * - R-34
     - The pair copied at the buffer choice is that of the last
       ``trial.prepare``, also for a burst without a trial start, whose
       re-seeds would then be turned.
     - medium
     - Not a defect. A job without the PMD filter takes (16384, 0)
       whatever pair is copied, and a burst without a trial start
       re-seeds without the filter. The text now says so, names the pair
       in the re-seed row and lists its reset.
     - tap-update PMD seed cases ``rot_handover_only`` and
       ``rot_full_only`` (no trial start, valid offset, no rotation); no
       re-seed case of it
   * - R-35
     - A burst writes back after its last LLR, so a burst starting less
       than about 184 cycles after the end of the previous burst of its
       ONU takes an older entry, and after reset the second burst of such
       a pair is uncorrected too.
     - medium
     - None in this revision. Stated as a limit in interface section 11
       and listed among the known issues. The same_onu cases at the
       32-cycle guard and above the threshold were not added.
     - none
   * - R-36
     - The last table write that reaches the seed offset and the step was
       not given to the cycle, and the handover register was not said to
       hold the offset.
     - medium
     - Text added: the last broadcast is in tc - 2, tc the cycle of the
       clock result, and the offset moves into the handover register
       (burst sequencer 7.2.2).
     - none beyond the review of the RTL against the text
   * - R-37
     - Nothing tests the group-delay step, its wrap, the fallback without
       step or the bit toggled between bursts.
     - medium
     - None in this revision. The missing directed cases and the missing
       top-level test are listed among the known issues.
     - none
   * - R-38
     - Interface 8.3 said the position differs from the symbol centre by
       the clock-phase error only.
     - low
     - Text corrected: the position holds the step, and latency is
       counted from it.
     - none
   * - R-39
     - The sign of ``gd_coef`` and bits 31:16 of DISP_CFG were not stated.
     - low
     - Text added (interface 10.2 and 10.3).
     - none
   * - R-40
     - The engine listed 4 multipliers for the pair against five product
       steps, the asymmetry of s was not stated and the self-test had no
       stated bound.
     - low
     - Text corrected: 5 multipliers, the one-LSB asymmetry, and the
       self-test bound of 4 tap LSB (1.7 measured).
     - model self-test
   * - R-41
     - ``a_prepare_before_start`` was not listed, and the bench text put
       every request 8 cycles after ``trial.prepare``.
     - low
     - The property is described in burst sequencer 7.2.5 (it lives in
       ``osd_burst_seq_sva``, not in the tap update's checker), and the
       bench text gives 8, 23 and 31 cycles. A property that no
       ``trial.prepare`` falls between a trial start and its buffer choice
       was not added.
     - every top-level trial test with the checker bound
