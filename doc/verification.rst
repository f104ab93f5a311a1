======================================
Ostuni-DSP Top-Level Verification Plan
======================================

1. Testbench
============

The top-level testbench drives ``osd_top`` through its flat ports only and
checks it against the interface specification and the C reference model. It
is written in SystemVerilog with plain classes, mailboxes and tasks, and it
runs in Verilator 5.052 with timing, assertions, DPI-C and random initial
state. Every test is built for P = 64 and P = 8 from the same sources.

The components are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - ADC driver
     - calls the model once per cycle and drives the four lanes at the
       falling edge, in the cycle whose ``time_base`` the model time maps to
   * - Stimulus knobs
     - bursts that the model cannot draw (scrambled preamble, degenerate
       payload symbols, noise ahead of the preamble, a dimmed start,
       principal states that turn in mid-burst), added to the model's
       samples of the same cycle
   * - Grant model
     - AXI4-Stream source of 96-bit descriptors, each held from its send time
       until accepted
   * - APB model
     - APB4 requester with setup and access phases, records wait states and
       ``pslverr``
   * - Report sink
     - ``rpt_tready`` from a seeded random source, or held low to stall
   * - LLR scoreboard
     - framing, masks, tag and ONU, ordering, latency, zero slots, hard
       decisions against the model's bits, slip runs
   * - Report checker
     - one report per accepted grant in acceptance order, status, flags,
       invalid code, fields against the model's true values
   * - Port monitor
     - idle ports in reset, AXI4-Stream stability of report beats, report
       slot count at every grant, time base continuity

The model's time never restarts. A reset of the block only moves the offset
between the model cycle and ``time_base``, and bursts are placed in the time
base of the block.

The knobs build their bursts with the model's own generator, so bits, truth
and predictions come from the same code. Their samples are rounded once more
on top of the model's quantized samples, which adds 1/12 LSB squared of
noise per lane.

2. Checks
=========

2.1 LLR stream
--------------

A burst on the LLR stream starts with a beat that has ``first`` set. Its tag
and ONU select the oldest pending grant with that tag and ONU, and older
pending grants may then never deliver LLRs. The position of payload symbol 0
is the lowest set bit of ``sym_valid`` in that beat, and every later symbol
follows it without a gap. The checks below are made on every beat.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Count
     - exactly (L - 32) P symbols per polarization, ``first`` on the beat of
       symbol 0 and ``llr_tlast`` on the beat of the last symbol
   * - Continuity
     - beats of one burst in consecutive cycles, no first beat inside a burst
   * - Sideband
     - tag, ONU and format of the grant on every beat
   * - Pilot mask
     - set exactly at payload symbols n with n mod 64 = 0
   * - Zero slots
     - slots b = 2 and 3 on DP-QPSK bursts and on the pilots of every
       burst, and every slot of a position without a payload symbol, are
       zero
   * - Range
     - every LLR within +/-15
   * - Latency
     - every symbol leaves exactly 224 cycles after the ADC cycle of its grid
       position (section 2.4), not checked on SYNC_FAIL, whose payload is
       placed at the detected start
   * - Bits
     - hard decision (negative LLR is bit 1) against ``osd_model_bit``, a zero
       LLR counted as half an error, on bits 0 and 1 of DP-QPSK symbols and
       pilots and on all four bits of DP-16QAM data symbols
   * - Level pairs
     - at a fixed ``llr_scale_man``, for every DP-16QAM dimension whose two
       LLRs are below 15 in magnitude, abs(L0) + L2 (L2 >= 0) or
       abs(L0) + 2 L2 (L2 < 0) within 1.5 of 324 s16 / 2^17, where
       s16 = round(``llr_scale_man`` x 29309 / 2^16)
   * - Slips
     - a run starts when 16 of the last 32 symbols of one polarization have
       a wrong bit and ends when at most 4 have

2.2 Reports
-----------

A report is matched to the oldest accepted grant without a report, and its
tag, ONU and format must be that grant's. The status must be one that the
test allows for the grant. For a received burst the status must follow the
flags in the priority order of the specification, ``t_detect`` must lie
within 17 symbols of the true start, and ``llr_beats`` must equal the beats
seen on the LLR stream. A report without data must be zero outside its tag,
ONU, format, status and invalid code. The COLLISION flag is accepted on a
COLLISION report without a context, because the flag table lists that case.

Where a test asks for field checks, the figures in the following table are
compared with the model.

.. list-table::
   :header-rows: 1

   * - Field
     - Tolerance
   * - ``gain``
     - 1 dB against the model's expected gain
   * - ``clk_phase``
     - 0.125 symbol against the model's clock phase, modulo half a symbol
       at a DGD of 0.375 symbol or more, skipped with CLK_FALLBACK. The
       half-symbol tests accept CLK_FALLBACK only where the model finds the
       clock line weak.
   * - ``freq``
     - 30 MHz against the model's offset
   * - ``flags``
     - LOCKED set
   * - ``evm`` (``smoke`` only)
     - at most 0.25 of the symbol amplitude
   * - ``snr`` (``smoke`` only)
     - within 0.5 dB of the value that the EVM gives

DP-16QAM bursts get two further checks. Their BER of wrong signs may be at
most twice that of the model's own receiver on the same samples, so it is
zero where the model makes no error, and a burst for which the model gives
no bit count fails. Zero LLRs are left out of this comparison and counted
apart, because the model decides hard and never erases. At a fixed
``llr_scale_man`` of 5428 one LLR step is 54 symbol codes, so a sample
within 27 codes of a decision level gives a zero LLR about 20 to 30 times in
a 96-cycle burst at 22 dB. The estimates ``dgd``, ``pdl``, ``freq_acq``,
``freq``, ``snr`` and ``evm`` of the bursts reported OK with LOCKED are
compared with the bounds of section 9.4 of the interface specification, and
at least 95% of them (rounded down) must meet every bound in each test. A
test whose DP-16QAM bursts never reach OK with LOCKED fails, because nothing
was judged.

2.3 Ports
---------

In every cycle in which ``rst`` is high, ``grant_tready``, ``pready``,
``llr_tvalid`` and ``rpt_tvalid`` must be low, the first cycle of a reset
included. A report beat that
was offered must stay unchanged until it is accepted. A grant must never be
accepted while 16 reports are reserved and not yet delivered. ``time_base``
must advance by one in every cycle outside reset and read 0 or 1 in the first
cycle after it.

2.4 Symbol grid and latency
---------------------------

The receiver places symbol n at input sample 2 n + o from the placed start,
with o = 2 ``clk_phase`` in samples. The placed start lies on a sub-block
edge and therefore on an even sample, so every grid position equals o
modulo 2. For each burst the scoreboard collects, over every delivered
symbol, the grid offsets d from the true symbol centre for which the symbol
leaves exactly 224 cycles after the ADC cycle of its centre plus d. These
form an interval at most two samples wide, which is empty when the latency
varies within the burst. The burst passes when one offset in that
interval equals o minus the centre modulo 2 and is allowed by the following
table. A burst delivered a symbol early or late therefore fails, whatever
its BER.

.. list-table::
   :header-rows: 1

   * - Burst
     - Allowed offsets (samples)
   * - DGD below 0.375 symbol
     - 0, within 0.25
   * - DGD of 0.375 symbol or more, principal states split or random
     - 0, -1 or +1, each within 0.25
   * - DGD of 0.375 symbol or more, principal states on X and Y
     - 0 or +1, each within 0.25
   * - CLK_FALLBACK
     - anywhere within 1.25 of 0

The true centre is the mean of the two principal states. At half a symbol of
DGD with the principal states on X and Y, the later polarization is centred
half a sample after it and the earlier one half a sample before it. A grid
one sample off the centre therefore holds the later polarization one sample
after the centre and the earlier one a sample before it, one symbol apart
(section 8.4 of the interface specification). The latency counts from the
later polarization, so the offset is +1 whichever polarization is later,
and -1 shows a latency taken from the earlier one.

3. Test list
============

Every test prints one line ``TEST <name> PASS`` or ``TEST <name> FAIL
<reason>``, with its measured figures on ``FIGURE`` lines. Unless a row says
otherwise, bursts are DP-QPSK at Es/N0 20 dB with a random Jones matrix, DGD
up to a quarter symbol, an offset within +/-2 GHz, 500 kHz linewidth and 340 ps/nm
of dispersion, and PRECOMP holds the model's taps for that dispersion. The
offset range and the linewidth are scaled by P / 64 at P = 8, so the figures
per symbol stay those of the product build. The tests are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Target measured
   * - ``smoke``
     - four bursts of 48 to 128 cycles
     - OK, no bit error, every field checked, counters match the ports
     - latency (8.3 of the interface specification)
   * - ``registers``
     - reset values, random writes, byte strobes, read-only and unmapped
       addresses, ONU context words, second reset
     - values as written, PSLVERR only when unmapped, no wait states outside
       the context table, unwritten context entries read zero
     - context wait states
   * - ``early``
     - burst six cycles before its window
     - EARLY, no LLRs, the next grant OK
     -
   * - ``missed``
     - grant without a burst
     - MISSED, the next grant OK
     -
   * - ``truncated``
     - 96-cycle grant, transmission stopped after 60 cycles
     - TRUNCATED, full symbol count, no error before the loss, zeros from
       near the loss to the end
     - first zero symbol
   * - ``collision_step``
     - 9 dB power step in the payload
     - COLLISION with LLRs, COLLISION flag
     -
   * - ``collision_context``
     - three 48-cycle bursts 56 cycles apart, ``loss_count`` 2
     - OK, OK, then COLLISION without LLRs
     -
   * - ``invalid``
     - one grant per invalid code in use (LATE twice), around two valid
       grants, the LENGTH grant with ``fmt`` 1
     - INVALID with the code, the valid grants OK, an invalid grant takes no
       part in the overlap check
     -
   * - ``sync_fail``
     - 64-cycle burst whose preamble symbols are all replaced by random
       ones, then a clean burst
     - SYNC_FAIL with the SYNC_FAIL flag, no LOCKED, every payload symbol
       delivered with zero LLRs, then OK
     - status, flags, the model's frame-sync verdict
   * - ``low_conf``
     - line and point bursts (preamble and payload)
     - LOW_CONF flag, status LOW_CONFIDENCE (SYNC_FAIL allowed by
       priority), latency exact when delivered, BER at most 0.1 with
       LOW_CONFIDENCE and at most 1e-2 with LOCKED
     - status, flags, BER and latency of each burst
   * - ``window_edges``
     - bursts at the first and last symbol of a window, 17 and 40 symbols
       outside each edge
     - OK at the edges, EARLY or MISSED at 40 symbols
     - status at 17 symbols
   * - ``late_chain``
     - grants of 128 cycles with 8-cycle windows at 1000, 1160 and 1320, the
       first burst at 1012
     - MISSED, OK, OK
     -
   * - ``min_spacing``
     - 16 bursts of 48 cycles at 32-cycle guards, the start moving by 19
       samples each time
     - all OK, no COLLISION flag
     -
   * - ``same_onu``
     - six bursts of one ONU at minimum spacing
     - all OK
     -
   * - ``gain``
     - one ONU at -5, +5 and -5 dB, then -12, +8 and -12 dB
     - OK, gain within 1 dB, BER at most 1e-4, or 5e-4 for the -12 dB
       bursts, whose ADC floor holds them near 12.5 dB Es/N0
     - gain error per burst
   * - ``gain_high``
     - clipped bursts at +16, +18 and +20 dB
     - gain within 1 dB of the model receiver's gain on the same clipped
       samples; where the model's clock phase is half a symbol off, the grid
       may sit a sample off the true centre
     - gain error, clipping loss and clock phase per burst
   * - ``gain_strong``
     - four bursts at +11 to +12 dB, below clipping
     - gain within 1 dB of the model; fails unless a gain-window sub-block
       power reaches 2^22, the top bit of its field
     - gain error per burst
   * - ``reset_mid``
     - reset during the second of three bursts, a grant and an ID read in the
       first cycle after reset, then two bursts
     - grant accepted within two cycles, ID read without wait state, no
       report or LLR of an earlier grant, both later bursts OK
     - cycles to acceptance
   * - ``rpt_backpressure``
     - sink stalled, two valid and 18 invalid grants, then 30% ready
     - 16 slots filled, ``grant_tready`` low until a report leaves, every
       report in order
     - cycles with every slot reserved
   * - ``reseed``
     - 512-cycle burst, ``singular_min`` raised to 0xFFFF for about 30
       cycles in mid-payload, then restored, and a 64-cycle burst after it
     - both OK, exactly one re-seed in the report, no slip run, BER at most
       1e-3, so X and Y keep their order
     - re-seeds, reported slips, SWAP flag, BER
   * - ``half_even``
     - two 128-cycle bursts with half a symbol of DGD, principal states
       split evenly over X and Y, clock phase in [0.1, 0.4] and
       [0.6, 0.9] symbol, then a clean burst
     - all OK with LOCKED, every field checked, BER at most 1e-4, latency
       exact
     - clock phase, grid offset, BER per burst
   * - ``half_skew``
     - four 128-cycle bursts with half a symbol of DGD on the transmitted
       polarizations, X late and Y late, each at both clock halves
     - as ``half_even``
     - as ``half_even``
   * - ``half_spacing``
     - three 48-cycle half-symbol bursts (even, X late, Y late) and a clean
       one at 32-cycle guards
     - as ``half_even``, no COLLISION flag
     - as ``half_even``
   * - ``half_limits``
     - four skewed half-symbol bursts placed 15 to 16 symbols early (noise
       6 dB below the burst ahead of the preamble) and late (first 16
       symbols 30 dB down), each at both clock halves
     - as ``half_even``
     - placement error, then as ``half_even``
   * - ``half_reseed``
     - 512-cycle skewed half-symbol burst whose principal states turn to an
       even split over payload cycles 20 to 260, singular verdict forced as
       in ``reseed`` near payload cycle 380
     - OK, exactly one re-seed, no slip run, BER at most 1e-3 from payload
       cycle 300, latency exact
     - re-seeds, BER after the turn
   * - ``half_reset``
     - four rounds: a skewed half-symbol burst, reset 141, 150, 160 and 168
       cycles after its t0, then a grant and an ID read in the first cycle
       after reset and an even half-symbol burst
     - no report or LLR of the burst cut by the reset, grant accepted within
       two cycles, ID read without wait state, the later burst as
       ``half_even``
     - cycles to acceptance
   * - ``half_solver``
     - six 128-cycle half-symbol bursts at 32-cycle guards, so a payload job
       of one burst and the preamble job of the next are in the Stokes
       solver together
     - as ``half_spacing``
     - as ``half_even``
   * - ``payload_degenerate``
     - 512-cycle burst with a 45-degree Jones matrix whose payload data
       symbols are line-shaped from payload cycle 40 to 400 (pilots kept),
       singular verdict forced near payload cycle 300
     - OK with LOCKED, no LOW_CONF flag, exactly one re-seed, no slip run,
       BER at most 1e-3
     - re-seeds, reported slips, SWAP flag, BER
   * - ``collision_late``
     - 9 dB power steps at burst cycles 200 and 300 of two 384-cycle bursts,
       after window cycle 0 has left the delay line
     - COLLISION with LLRs and the COLLISION flag, then a clean burst OK
     - status and flags
   * - ``qam_clean``
     - six DP-16QAM bursts of 48 to 128 cycles at Es/N0 22 dB, the last two
       at ``llr_scale_man`` 5428 (21.2)
     - OK with LOCKED, every field checked, BER within the model's, level
       pairs exact, counters match the ports, estimates within bounds
     - BER of the RTL and of the model receiver per burst
   * - ``qam_mixed``
     - six DP-QPSK (20 dB) and six DP-16QAM (22 dB) bursts of 48 to 128
       cycles in random order at 32-cycle guards
     - all OK with LOCKED, every field checked, no COLLISION flag, DP-QPSK
       without bit errors, DP-16QAM as ``qam_clean``
     - as ``qam_clean``
   * - ``qam_same_onu``
     - one ONU sends a DP-QPSK burst (+4 dB) and two DP-16QAM bursts (-4 and
       0 dB) at 32-cycle guards with offsets within 20 MHz of each other,
       ``freq_prior_enable`` set
     - all OK with LOCKED, every field checked, no FREQ_PRIOR on the first
       burst, FREQ_PRIOR on the third, context entry valid with the third
       burst's gain, clock phase and frequency
     - FREQ_PRIOR of each burst, context words
   * - ``qam_llr``
     - the bursts of ``qam_clean`` and ``qam_mixed`` with the DP-16QAM
       bursts at Es/N0 16 dB, where the model receiver makes errors in
       every burst
     - as ``qam_clean`` and ``qam_mixed`` without the estimate bounds
     - BER of the RTL and of the model receiver per burst
   * - ``monitor_freq``
     - 40 bursts of 128 cycles at 32-cycle guards, Es/N0 7 to 20 dB, DGD
       up to half a symbol, PDL up to 3 dB
     - at least 95% of the bursts reported OK with LOCKED have ``freq_acq``
       and ``freq`` within their bounds
     - rms error of both estimates
   * - ``acquisition``
     - 500 bursts of 128 cycles at 32-cycle guards, Es/N0 7 dB, DGD up to
       half a symbol, random ONU, power within +/-7.5 dB
     - at least 99% OK with LOCKED, no slip run and no reported slip
     - locked fraction, frequency and gain error
   * - ``penalty``
     - 8 bursts of 128 cycles at each of 9, 10, 11 and 12 dB
     - BER judged against theory by the model's script, at most 0.6 dB
       penalty at 1e-3
     - BER per point
   * - ``tracking``
     - 50 bursts of 4095 cycles at 32-cycle guards, Es/N0 8 dB, polarization
       rotating at 1 Mrad/s on the Poincare sphere about a random axis, DGD
       up to half a symbol, random ONU, power within +/-7.5 dB
     - every burst OK with LOCKED, no slip run, no reported slip, BER at
       most 3e-2
     - bursts that held lock, BER per burst (``+rotation=`` in rad/s and
       ``+dgd_max=`` in symbols give a control run)
   * - ``acquisition16``
     - as ``acquisition`` with DP-16QAM payloads at Es/N0 14 dB
     - as ``acquisition``
     - as ``acquisition``
   * - ``penalty16``
     - 8 DP-16QAM bursts of 128 cycles at each of 16, 17, 18, 19 and 20 dB
     - BER judged against DP-16QAM theory by the model's script, at most
       1.0 dB penalty at 1e-3
     - BER per point
   * - ``tracking16``
     - as ``tracking`` with DP-16QAM payloads at Es/N0 15 dB
     - as ``tracking``
     - as ``tracking``
   * - ``pdl_long``
     - 10 DP-QPSK bursts of 4,095 cycles at 32-cycle guards, Es/N0 8 dB,
       3 dB PDL on a random axis, DGD up to a quarter symbol, random ONU,
       power within +/-7.5 dB, loop registers at their reset values
     - every burst OK with LOCKED, no slip run, no reported slip, at most
       one re-seed, BER at most 3e-2, and a BER of wrong signs at most twice
       that of the model receiver on the same samples
     - bursts that held lock, re-seeds, BER of the RTL and of the model
       receiver, BER over the second half of each burst (``+bursts=``,
       ``+pdl=`` and ``+esn0=`` give a control run)
   * - ``pdl_long_rot``
     - as ``pdl_long`` with the polarization rotating at 1 Mrad/s as in
       ``tracking``
     - as ``pdl_long``
     - as ``pdl_long``
   * - ``pdl_long_high``
     - as ``pdl_long`` at Es/N0 20 dB, where nearly every decision is
       right and the decision-directed loop runs at its full gain
     - as ``pdl_long``
     - as ``pdl_long``
   * - ``pdl_long16``, ``pdl_long16_rot``
     - as ``pdl_long`` and ``pdl_long_rot`` with DP-16QAM payloads at
       Es/N0 15 dB
     - as ``pdl_long``
     - as ``pdl_long``

Every test keeps the reset values of the detector thresholds (``DET_ON``
and ``DET_OFF``). ``acquisition``, ``penalty``, ``tracking``, their
DP-16QAM versions and the five ``pdl_long`` tests run outside the default
list. The rotation rate of ``tracking`` and of the ``pdl_long`` tests is
scaled by P / 64 at P = 8, like the offsets.

4. Readings of the specification
================================

Where the specification leaves room, the tests take the readings below.

.. list-table::
   :header-rows: 1

   * - Topic
     - Reading
   * - Position of a symbol
     - the grid position 2 n + o of section 2.4, taken from the reported
       clock phase, not the true centre, so a centre near a cycle edge
       needs no allowance
   * - Half-symbol DGD
     - from a DGD of 0.375 symbol the half-symbol choice of the trial is
       free, so the clock phase is judged modulo half a symbol and the grid
       may lie one sample off the true centre
   * - Later polarization
     - in the model a principal state s1 = +1 delays X by half the DGD and
       advances Y by as much, and s1 = -1 does the reverse. The skew tests
       use both.
   * - Degenerate payload window
     - the interface specification gives no report field for it, so
       ``payload_degenerate`` checks only that the re-seed does not use its
       estimate: an identity seed against a 45-degree Jones matrix would
       mix X and Y
   * - Turning principal states
     - the knobs cross-fade two renders of the same symbols and noise with
       different principal states. The channel is not unitary during the
       turn, which is faster than the tracking target, so ``half_reseed``
       bounds the BER only after it
   * - Placement limits
     - the 16-symbol tolerance of section 7.1 of the interface
       specification holds at the acquisition conditions. ``half_limits``
       reaches 15 to 16 symbols with noise ahead of the burst or a dimmed
       start, and frame sync must still find the burst within its
       +/-18-symbol search
   * - Lock with low confidence
     - LOCKED may be set on a LOW_CONFIDENCE burst, because lock follows the
       normal decision-directed criteria and the LOW_CONF flag already makes
       it visible. A lock at a BER above 1e-2 is a silent lock and fails.
   * - Window edges at 17 symbols
     - the detector may place the start up to 16 symbols late or early, so
       a burst 17 symbols outside a window may still be received; only
       bursts 40 symbols outside must be EARLY or MISSED
   * - First cycle after reset
     - inputs are driven in the first cycle with ``rst`` low, and the grant
       must be accepted by the end of the next cycle
   * - Truncation zeros
     - zeros start within one cycle before the loss point and
       ``loss_count`` sub-blocks plus two cycles after it, and bits are
       counted only up to 64 symbols before the loss, where the carrier
       window still sees the burst alone
   * - Writable bits
     - only the listed fields are compared after a write
   * - Forced singularity
     - the specification gives no port that makes the equalizer singular, so
       ``reseed`` forces the singular verdict instead: at ``singular_min``
       0xFFFF the check of the tap update (Ostuni-DSP Receiver
       Microarchitecture, section 7.7.5) finds every response singular unless
       rho^2 reaches 65535/65536, and the 64-cycle hold-off of section 7.7.6
       allows one re-seed only
   * - Loss of lock under rotation
     - a slip run of the LLR scoreboard, a reported slip, a status other
       than OK or a missing LOCKED flag at the end of the burst
   * - Offsets at P = 8
     - the +/-2 GHz range belongs to the product symbol rate, so offsets and
       linewidth are scaled by P / 64 and the frequency tolerance is kept per
       symbol
   * - LOW_CONFIDENCE with SYNC_FAIL
     - a degenerate preamble may also fail frame sync, and SYNC_FAIL then
       wins by priority with the LOW_CONF flag set
   * - Context forwarding at the minimum guard
     - a burst's write-back comes about 60 cycles after its last symbol
       leaves the delay line, later than the handover of the next burst of
       its ONU but before that of the one after. ``qam_same_onu`` therefore
       requires FREQ_PRIOR only on the third burst, whose grant was armed
       while the entry was still invalid, and leaves it free on the second
   * - BER of DP-16QAM bursts
     - the implementation floor makes a few bit errors possible at 22 dB, so
       the model's receiver, which sees the same samples, sets the limit
       instead of a fixed zero
   * - Fixed LLR scale
     - ``llr_scale_man`` takes the place of the burst's scale s, and the
       DP-16QAM LLRs of a dimension come from one sample y, so the level
       pair rule of section 2.1 holds whatever the noise
   * - Power step after window cycle 0
     - the COLLISION condition of section 7.3 of the interface specification
       holds while the burst is active, so a step seen after window cycle 0
       must still reach the report

5. Running
==========

``make test`` builds both sizes side by side into ``build/tb_p64`` and
``build/tb_p8`` and then runs the list in ``dv/tb/tests.txt`` on both at
once, each with half of ``TB_JOBS`` (the core count by default). The
stimulus knobs are compiled by ``dv/tb/tb.mk`` apart from the model archive
and linked into both builds. ``make test-acq``, ``make test-penalty`` and
``make test-tracking`` run the long target tests at P = 64, and ``make
test-acq16``, ``make test-penalty16`` and ``make test-tracking16`` run their
DP-16QAM versions, and ``make test-pdl-long`` runs the five ``pdl_long``
tests two at a time. The penalty runs write their points to a file in the
log folder, and the model's BER script judges it with the limit of the
format (0.6 dB or 1.0 dB). ``dv/tb/run_tests.sh`` runs a list on one build,
prints each result and the figures, and ends with ``N passed, M failed``. A
failure whose test is named in ``dv/tests/known_failures.txt`` is reported as
known and does not make the script exit non-zero. The seed is set with
``TB_SEED`` and applies to the model, the testbench and Verilator's random
initial state. The logs are written to ``logs/`` in the build folder, and
each holds a REPORT line per report, a MODEL line with the model's true
values for each burst, and LLR lines at the first and last beat of each
burst.

Two switches help to find where a burst departs from the model. With
``+list_errors`` the scoreboard prints an ERRSYM line for every payload
symbol with a wrong or zero LLR (cycle, lane, polarization, symbol, sent
bits and LLRs). With ``+capture_grant=N``, ``qam_clean`` arms the capture
buffer on the tag of grant N and prints its words as CAPWORD lines at the
end of the test. The probe's register accesses draw nothing from the random
sequence, so the bursts and their noise are those of the plain run.

The generated C++ is compiled at ``-O1`` (``TB_OPT``) with its functions
split at 3,000 statements (``TB_SPLIT``), and the code that runs once stays
at ``-O0`` (``TB_OPT_SLOW``). The split keeps the build of the product size
near that of ``-O0``, and the tests run 4 to 7 times faster than at ``-O0``.

6. Cover points
===============

The following table gives the cover points that the tests must reach. Each
is counted from the FIGURE lines and the logs.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - every report status 0 to 7
     - status tests
   * - every invalid code in use (1, 3, 4 and 5)
     - ``invalid``
   * - start at every sub-block of a cycle at P = 64 and every sample phase at
       P = 8
     - ``min_spacing``
   * - partial first and last beats at several lane offsets
     - ``smoke`` and ``min_spacing``
   * - all 16 report slots reserved
     - ``rpt_backpressure``
   * - grant and APB access in the first cycle after reset
     - ``reset_mid``
   * - APB wait states on the context table, PSLVERR, partial strobes
     - ``registers``
   * - two bursts of one ONU within one write-back delay
     - ``same_onu``
   * - 20 dB power step between bursts
     - ``gain``
   * - both acquisition contexts busy
     - ``collision_context``
   * - half-symbol shift of +1 and of -1 sample, principal states split and
       on X or Y
     - ``half_even``, ``half_skew``
   * - placement 15 to 16 symbols early and late
     - ``half_limits``
   * - reset between t0 + 138 and t0 + 171
     - ``half_reset``
   * - payload and preamble jobs in the Stokes solver together
     - ``half_solver``
   * - DP-QPSK and DP-16QAM bursts back to back in both orders
     - ``qam_mixed``
   * - DP-16QAM burst after a DP-QPSK burst of the same ONU, and a
       write-back forwarded into an armed grant
     - ``qam_same_onu``
   * - DP-16QAM LLRs at the burst's scale and at a fixed scale
     - ``qam_clean``

7. Results
==========

7.1 Loop delays 14 and 44
-------------------------

The design of commit b0480a4 (CMA and radius-directed loop delay 14,
decision-directed delay 44, ``QAM_CFG`` reset 0x000F0899) was run at seed 1
with this testbench. The product build was made with ``make TB_JOBS=3
tb-p64`` and every test ran on it side by side by ``dv/tb/run_tests.sh -s 1
build/tb_p64``. The reference model of that commit still has the loop
delays 17 and 46 and the old ``QAM_CFG`` reset, so the model's predictions
and the BER comparisons with the model receiver below use those settings.
Lint, elaboration, the unit testbenches and the mutants were not run. The
results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - Result
     - Figures
   * - ``acquisition``
     - ``make test-acq``
     - FAIL
     - 474 of 500 bursts (94.8%) locked without a slip. The model predicts
       469 and agrees on 487. Frequency error 158 MHz rms, gain error
       0.10 dB rms, every delivered burst at the latency of section 2.4.
   * - ``penalty``
     - ``make test-penalty``
     - FAIL
     - 0.63 dB at BER 1e-3 (BER 4.8e-3, 1.7e-3, 4.9e-4 and 1.1e-4 at 9 to
       12 dB)
   * - ``tracking``
     - ``make test-tracking``
     - PASS
     - 50 of 50 bursts held lock, BER 8.1e-3 to 1.1e-2
   * - ``acquisition16``
     - ``make test-acq16``
     - FAIL
     - 472 of 500 bursts (94.4%) locked without a slip. The model predicts
       456 and agrees on 476. Frequency error 1.6 MHz rms, gain error
       0.06 dB rms.
   * - ``penalty16``
     - ``make test-penalty16``
     - FAIL
     - 1.90 dB at BER 1e-3 (BER 6.9e-3, 3.1e-3, 1.5e-3, 5.8e-4 and 2.9e-4
       at 16 to 20 dB)
   * - ``tracking16``
     - ``make test-tracking16``
     - FAIL
     - 45 of 50 bursts held lock. Three bursts at DGD 0.39 to 0.49 symbol
       lost lock with 55 to 61 corrected slips, and two at DGD 0.45 and
       0.49 had a slip run without a reported slip.
   * - ``pdl_long``, ``pdl_long_rot``
     - ``make test-pdl-long``
     - FAIL
     - 9 of 10 held in each, one pilot-corrected slip, no re-seed
   * - ``pdl_long_high``
     - ``make test-pdl-long``
     - FAIL
     - 5 of 10 held, 9 re-seeds in all and up to 4 on one burst
   * - ``pdl_long16``
     - ``make test-pdl-long``
     - FAIL
     - 5 of 10 held, one corrected slip on each of the other five, no
       re-seed
   * - ``pdl_long16_rot``
     - ``make test-pdl-long``
     - FAIL
     - 5 of 10 held. One burst took 46 corrected slips and a re-seed, and
       four took one slip each.
   * - default list, P = 64
     - ``make test`` (``.ci/run``)
     - 42 of 46
     - ``monitor_short``, ``qam_clean``, ``qam_mixed`` and ``qam_same_onu``
       fail on the SNR bound only, as listed
   * - default list, P = 8
     - ``make test`` (``.ci/run``)
     - 42 of 46
     - the same four tests fail

The default lists ran in ``.ci/run`` on this tree. Compared with the tree
before the loop delays of 14 and 44 cycles, the shorter loops raise the acquisition of both formats
and the DP-16QAM tracking, and halve the loss of ``pdl_long_high``, whose
decision-directed loop at ``dd_shift`` 9 is still below a margin of 1 at
3 dB PDL.

7.2 Long bursts with PDL
------------------------

The ``pdl_long`` tests were run at seed 1 on the product build of commit
9cc0a5d with this testbench, by ``dv/tb/run_tests.sh -j 3 -s 1
build/tb_p64`` (the tests of ``make test-pdl-long``). Each test holds 10
bursts of 4,095 cycles at 3 dB PDL. The BER ranges count wrong signs only,
and the model receiver's BER is that of the same bursts. The results are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Held
     - Re-seeds
     - BER of the RTL
     - BER of the model receiver
     - Lost bursts
   * - ``pdl_long``
     - 9 of 10
     - 0
     - 9.0e-3 to 1.3e-2
     - 1.1e-2 to 1.4e-2
     - one pilot-corrected slip, on the burst that the model receiver also
       loses
   * - ``pdl_long_rot``
     - 9 of 10
     - 0
     - 1.0e-2 to 1.3e-2
     - 1.2e-2 to 1.5e-2
     - one pilot-corrected slip, on a burst that the model receiver holds
   * - ``pdl_long_high``
     - 0 of 10
     - 29 (0 to 5 per burst)
     - 4.6e-3 to 1.7e-2
     - 1.0e-2 to 4.3e-2
     - every burst, with 1 to 9 corrected slips and a reported SNR of 8.3
       to 11.0 dB. The model receiver loses every burst as well.
   * - ``pdl_long16``
     - 5 of 10
     - 0
     - 7.6e-3 to 5.2e-2
     - 9.9e-3 to 3.4e-2
     - 1 to 66 corrected slips, on exactly the five bursts that the model
       receiver loses
   * - ``pdl_long16_rot``
     - 0 of 10
     - 4 (2 on each of two bursts)
     - 1.1e-2 to 0.44
     - 1.4e-2 to 0.41
     - every burst, with up to 155 corrected slips. The model receiver
       loses 9 of the 10.

For every burst that held, the BER over the second half is at most 1% above
that of the whole burst, so no loop drifts off slowly. At 8 dB the decision
errors lower the gain of the decision-directed loop, and the DP-QPSK bursts
hold. At 20 dB the DP-QPSK loop at ``dd_shift`` 9 diverges, as the
tap-update section predicts for a margin below 1, and the re-seeds do not
recover it. Two control runs of ``pdl_long`` at P = 8 with
``+esn0=20 +bursts=4`` compare the same four bursts with and without PDL. At
3 dB PDL every burst lost lock with 3 to 8 re-seeds, and with ``+pdl=0``
every burst held without a re-seed or a bit error. The DP-16QAM losses at 15
dB are slips of the phase search, which the model receiver makes on the same
bursts, with no re-seed. With rotation the DP-16QAM bursts fail as in
``tracking16``.

7.3 DP-16QAM tests
------------------

The DP-16QAM tests were run at seed 1 on the design with the DP-16QAM logic,
the default list by ``.ci/run`` from a clean clone (``make test``) and the
target tests by ``dv/tb/run_tests.sh -s 1 build/tb_p64`` on the product
build taken just before the equalizer's three-multiplier product and the
DGD CORDIC's timing change, both bit-identical in side-by-side simulation.
The results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - P = 64
     - P = 8
   * - ``qam_clean``
     - FAIL, every burst OK and LOCKED with latency 224, SNR 17.9 to
       18.5 dB against the bound of 20.5 dB at 22 dB, and three bursts with
       more than twice the model receiver's bit errors
     - FAIL, no bit error, SNR below the bound as at P = 64
   * - ``qam_mixed``, ``qam_same_onu``
     - FAIL, bit errors as the model receiver's, SNR below the bound
     - FAIL, SNR below the bound
   * - ``qam_llr``
     - PASS, 22,977 LLR level pairs, BER at most about 1.3 times the model
       receiver's
     - PASS, 2,940 LLR level pairs
   * - ``acquisition16``
     - FAIL, 437 of 500 (87.4%) locked without a slip, the model predicts
       456 and agrees on 477
     - not run
   * - ``penalty16``
     - FAIL, 2.09 dB at BER 1e-3 (BER 7.8e-3, 3.7e-3, 1.8e-3, 7.3e-4 and
       4.6e-4 at 16 to 20 dB)
     - not run
   * - ``tracking16``
     - FAIL, 20 of 50 bursts held lock at 1 Mrad/s and 15 dB; a control run
       without rotation (``+rotation=0 +bursts=20``) held 19 of 20
     - not run

7.4 Earlier results
-------------------

The results below were measured at seed 1 on the design of commit 61d4479,
which holds the shared definitions of the half-symbol trial but not yet its
logic. The default list was run by ``dv/tb/run_tests.sh -j 3 -s 1`` on
``build/tb_p64`` and ``-j 2`` on ``build/tb_p8``, and the target tests by
``make test-acq``, ``make test-penalty`` and ``make test-tracking`` with
``TB_JOBS=2``. Lint, elaboration and the unit testbenches were not run for
these results. The results of the default list are given in the following
table. A test that is not listed passed at both sizes.

.. list-table::
   :header-rows: 1

   * - Test
     - P = 64
     - P = 8
   * - ``sync_fail``
     - PASS, SYNC_FAIL with zero LLRs on all 2,048 symbols
     - FAIL, SYNC_FAIL as at P = 64, but the clean burst after it is
       LOW_CONFIDENCE
   * - ``low_conf``
     - PASS, line burst LOW_CONFIDENCE without LOCKED, exact latency, BER
       0.24, point burst SYNC_FAIL with LOW_CONF
     - FAIL, line burst LOW_CONFIDENCE with LOCKED, 6.5 symbols off, BER
       0.48
   * - ``gain``
     - FAIL, the -12 dB burst after the +8 dB burst ends in SYNC_FAIL
     - PASS
   * - ``min_spacing``
     - PASS
     - FAIL, LOW_CONFIDENCE on a normal burst at 20 dB
   * - ``reset_mid``
     - PASS
     - FAIL, LOW_CONFIDENCE on both bursts after the reset
   * - ``half_even``
     - PASS, neither burst shifted by the trial
     - FAIL, the burst at clock phase 0.126 takes the other half (0.643),
       estimates the frequency 0.10 turn per symbol off and locks at BER
       0.51
   * - ``half_skew``
     - FAIL, the X-late burst whose grid lies one sample late keeps one
       polarization a symbol off, BER 0.25 with LOCKED
     - FAIL, as at P = 64, and the Y-late burst on the grid one sample
       early counts its latency from the earlier polarization
   * - ``half_spacing``
     - FAIL, the X-late burst counts its latency from the earlier
       polarization (grid offset -0.98), both skewed bursts at BER 0.25
     - FAIL, as at P = 64, and the even and the clean burst are
       LOW_CONFIDENCE
   * - ``half_limits``
     - FAIL, three of four skewed bursts at BER 0.25, two without LOCKED,
       one with its latency from the earlier polarization
     - FAIL, as at P = 64, and the early X-late burst is LOW_CONFIDENCE
       with a wrong frequency
   * - ``half_reseed``
     - FAIL, the skewed burst counts its latency from the earlier
       polarization, 6 reported slips, BER 0.26 before and 0.28 after the
       re-seed
     - PASS, one re-seed, BER 6.9e-4 after the turn
   * - ``half_reset``
     - PASS, grant accepted one cycle after each reset, all four later
       bursts OK at BER 0
     - FAIL, every burst after a reset LOW_CONFIDENCE, three at BER 0.5
   * - ``half_solver``
     - FAIL, as ``half_spacing`` for the X-late and Y-late bursts
     - FAIL, as at P = 64, and one even burst takes the other half at BER
       0.5
   * - ``payload_degenerate``
     - PASS, one re-seed, no slip, no bit error
     - FAIL, the normal preamble is LOW_CONFIDENCE, then SWAP, a slip and
       BER 0.49
   * - ``collision_late``
     - FAIL, both steps end OK without the COLLISION flag
     - FAIL, as at P = 64
   * - all others (12)
     - PASS
     - PASS

At seed 2 the new tests at P = 8 gave the same failures, except that
``payload_degenerate`` passed and ``half_reseed`` failed as at P = 64 at
seed 1.

The target tests ran at P = 64 only. Their results are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``acquisition``
     - FAIL
     - 405 of 500 bursts (81.0%) locked without slip. The reference model
       predicts 406 and agrees on 487. Every delivered burst met the
       latency of section 2.4. The frequency error is 507 MHz rms and the
       gain error 0.10 dB rms. The run took 7.5 minutes.
   * - ``penalty``
     - FAIL
     - BER 4.9e-3, 2.1e-3, 6.1e-4 and 1.6e-4 at 9, 10, 11 and 12 dB, a
       penalty of 0.80 dB at 1e-3
   * - ``tracking``
     - FAIL
     - 46 of 50 bursts held lock with BER 8.2e-3 to 1.0e-2. The four
       losses have DGD of 0.40, 0.46, 0.49 and 0.49 symbol, with 3 to 12
       reported slips and BER 1.2e-2 to 8.6e-2. The run took 14 minutes.

The figures below were measured on earlier designs, and they were not
measured again.
On the design of commit a82c6cb, ``make -k -j 4 lint test elab``, the
command of the continuous integration, took 352 s and 380 s of wall time in two runs on a shared
machine of 8 cores. The build of the P = 64 testbench took 256 s to 286 s of
that, and the default list about 10 s at each size. On the design of commit b3d3d96 the P = 64 build
took 209 s with ``TB_OPT=-O0`` and no function split and 279 s at the
settings above, a difference within the spread of the shared machine, while
``penalty`` ran in 68 s instead of 9.5 s and ``min_spacing`` in 13.7 s
instead of 3.1 s.

8. Formal proofs
================

The ordering, forwarding and progress rules of the burst sequencer are
proved with SymbiYosys on its submodules at reduced sizes. The grant queue
depth (``QUEUE_DEPTH``), the depth of the queue of reports without data
(``DEPTH``) and the number of table entries (``ENTRIES``) are module
parameters whose defaults are the package values, so the product build is
unchanged. The proofs use P = 8, a grant queue of 2 entries, a fill queue of
4 entries and a table of 2 entries, the smallest sizes at which grants,
fills and table requests still meet. The wrappers are in ``dv/formal`` and
``make formal`` runs them (``dv/formal/README.rst``).

The time base, the grant descriptors, the detector decisions (match, match
without a context, start before the window), the write-backs and the APB
requests are free inputs, so a proof holds for any sequence of them. The
assumptions are a reset in the first cycle, report slots numbered by
acceptance, a match only with a head grant, an APB request held with its
fields until ``ack``, and ONU numbers below the table size.

The proofs are listed in the following table. The run times are those of one
``make formal`` on commit 8030bae, on the shared 8-core machine at a load
of about 20, and took 137 s in all. An earlier run at a load near 35, with
the progress proof at depth 12, took 389 s, above the five minutes aimed
at for the stage. No seed applies.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Depth
     - Time
   * - ``fill``
     - Fills leave the queue in push order, each once, the queue never
       overflows while fills do not outnumber the slots, and with the sink
       ready a fill is offered within ``DEPTH`` cycles of its push
     - abc pdr
     - unbounded
     - 10 s
   * - ``grant_order``
     - Every accepted grant gets exactly one outcome. An invalid grant is
       filled in the next cycle with its slot, and a valid one enters the
       queue and leaves it in acceptance order, as a fill one cycle after its
       pop or as a matched burst in the cycle of its pop. The queue level
       equals the grants accepted and not yet left.
     - abc pdr
     - unbounded
     - 5 s
   * - ``grant_progress``
     - A head grant whose window has closed (arrival offset against the
       window end at least ``CLOSE_AT``) leaves in that cycle, a waiting
       entry becomes the head in the next cycle, and with a free report slot
       the port refuses a grant only while the queue is full
     - smtbmc yices
     - 10 cycles
     - 30 s
   * - ``table_forward``
     - An armed head grant holds its ONU's entry as the interface rules give
       it, for arming after or in the cycle of a write-back, a write in the
       cycle the read answers, and an APB write or read around either. A
       write-back in the write half of an APB write to another entry waits
       in the table, so the cycle after each write-back is not checked.
     - abc pdr
     - unbounded
     - 88 s
   * - ``table_apb_meet``
     - As ``table_forward``, with a write-back in the write half of an APB
       write to the same entry
     - smtbmc yices
     - 8 cycles
     - 4 s, fails

Each passing proof was run once by hand on a copy of the RTL with one planted
fault, and each failed there: the fill queue writing its second fill over
the first, the grant queue not popping a matched head, the head closing one
cycle late, and the arming read dropping a write of its response cycle. The
last was found by a bounded run of the table wrapper (smtbmc, depth 9), as
pdr did not finish on it within 300 s. The fill bound also fails when it is
lowered by one cycle. These runs are not
part of ``make formal``.

The ``table_apb_meet`` proof fails, and it is listed as a known failure. The
table holds such a write-back for one cycle and then writes it whole, so it
wins for every field, as section 7.2.7 of the design description states. The
interface specification, section 11, gives the APB word its own fields and
the write-back the other word. The counterexample has 6 cycles.

Together the proofs cover the sequencer's part of the report path. They
start at the accepted grant and end at its outcome: an invalid fill, a fill
of a closed or context-less grant, or a matched burst handed to the contexts
and the event queue. A report of a closed window is offered on the fill port
at the earliest two cycles after the close, and at the latest ``DEPTH`` + 1
cycles after it with the sink ready. At the product size of 16 slots the
same argument gives 17 cycles, which was not proved at that size. The
matched burst's way through the event queue, the delay line, the handover
and the monitor's fill of its slot is covered in simulation only, by the
slot checks of ``osd_burst_seq_sva`` (a slot is reserved when free, filled
when open and filled once) and the monitor's own checkers.

Each proof property is also a concurrent assertion of ``osd_burst_seq_sva``,
bound in every simulation, as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent assertions
   * - ``fill``
     - ``a_fill_queue_order``, ``a_fill_queue_count``,
       ``a_fill_queue_room``, ``a_fill_offered_in_time``
   * - ``grant_order``
     - ``a_invalid_fill_at_once``, ``a_head_fill_in_order``,
       ``a_match_in_order``
   * - ``grant_progress``
     - ``a_head_closes``, ``a_head_loads``, ``a_grant_port_free``
   * - ``table_forward``, ``table_apb_meet``
     - ``a_armed_entry_current``, ``a_wb_not_lost``

The following were not proved. The two acquisition contexts are never both
busy at legal spacing only by the simulation check
``a_context_free_at_legal_spacing``, because the context logic frees a
context through the Stokes result and the handover register at the
delay-line output, about 160 cycles after the start, and no proof of it was
run. Forwarding of table writes into the contexts and the handover register
was not proved, and neither was an APB read meeting a write-back in its
acknowledge cycle. A grant that never closes because the time base does not
reach its window end is outside the progress proof, which bounds the close
and not the window.