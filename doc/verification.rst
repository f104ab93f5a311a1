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
       falling edge, in the cycle whose ``time_base`` the model time maps to.
       A DC offset per lane (``osd_model_set_dc``) is added to the analog
       value ahead of clipping and rounding, from the next cycle drawn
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

The model's lock, estimates and bits are predicted without the DC offsets,
which is the receiver that the specification promises once the DC loop has
settled. The offsets are cleared by ``osd_model_init``.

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
   * - ``det_place``
     - six bursts at -6 to 0 dB, each starting half a sub-block into the
       first sub-block of a cycle, or into the last one for odd bursts, so
       that at P = 64 a start placed one sub-block early or late moves to
       another cycle
     - ``t_detect`` equal to the cycle of the start placed by the model's
       detector on the same samples (7.1 of the interface specification)
     - ``t_detect`` and the model's cycle per burst
   * - ``dc_offset``
     - ADC offsets of +24.5, -31.25, +12.75 and -38 LSB on XI, XQ, YI and
       YQ, on the lanes through a second reset, CTRL and FE_CFG at their
       reset values (``dc_shift`` 12). The first window opens 8 time
       constants (8 x 2^dc_shift = 32,768 cycles) after the reset, then
       four bursts of 48 to 128 cycles at -6 to +1 dB
     - as ``smoke`` with EVM and SNR. The gain is within 0.1 dB and the
       SNR at most 1 dB below the model receiver's on the same channel
       without offsets. CNT_UNMATCHED is 1 (the start that the offsets
       place after reset) and CNT_DETECT one above the grants
     - gain error against the model receiver and the truth, SNR of the
       RTL and of the model receiver, per burst
   * - ``dc_step``
     - ``dc_shift`` 4, five sets of offsets of up to 41 LSB, each followed
       by a burst at 0 dB and one at -6 dB. The second set reverses every
       lane and the fourth is zero. A change waits 48 cycles after the
       previous grant's span, and the next window opens 8 x 2^dc_shift =
       128 cycles after it. Then ``dc_enable`` is low for 64 cycles, and a
       burst at -6 dB follows 128 cycles after it is set again
     - as ``dc_offset`` without the SNR comparison, and one unmatched start
       for each change and for the cleared ``dc_enable``, whose residual
       power exceeds 4 DET_ON
     - as ``dc_offset``
   * - ``reset_mid``
     - reset during the second of three bursts, a grant and an ID read in the
       first cycle after reset, then two bursts
     - grant accepted within two cycles, ID read without wait state, no
       report or LLR of an earlier grant, both later bursts OK
     - cycles to acceptance
   * - ``reset_pulse_beats``
     - rounds of one 48-cycle burst with ``rst`` high for exactly one cycle
       at 1 to 10 cycles after its first LLR beat, one round per offset and
       format, a grant and an ID read in the first cycle after the reset,
       then a 64-cycle burst of the same format
     - ``llr_tdata``, ``llr_tuser`` and ``llr_tlast`` zero in every cycle
       after the reset with ``llr_tvalid`` low, no checker firing, the grant
       accepted within two cycles and the read without wait state, no LLR
       or report of the cut burst, every later burst OK with LOCKED and at
       most twice the model receiver's wrong signs
     - beats before each reset, cycles to acceptance, BER of the later
       bursts
   * - ``reset_pulse_after``
     - as ``reset_pulse_beats`` with the reset at 1 to 3 cycles after the
       last LLR beat
     - as ``reset_pulse_beats``
     - as ``reset_pulse_beats``
   * - ``reset_two_cycles``
     - as ``reset_pulse_beats`` with ``rst`` high for two cycles from 5
       cycles after the first LLR beat, as a control of the two tests above
     - as ``reset_pulse_beats``
     - as ``reset_pulse_beats``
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
   * - ``stale_verdict``
     - three pairs of 48-cycle bursts, the first of each cut 4, 6 or 8
       cycles plus the span of ``loss_count`` sub-blocks before its end and
       the second placed at the 32-cycle guard, ``singular_min`` raised to
       0xFFFF from 200 cycles after the first start until 185 cycles after
       the second start
     - first TRUNCATED with the TRUNC flag, second OK with every field
       checked and no re-seed in its report, so no verdict on the old taps
       re-seeds the next burst
     - re-seeds of both bursts of each pair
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
   * - ``pmd_even``
     - six 128-cycle bursts with half a symbol of DGD split evenly, Omega
       along +s2, -s2, +s3 and -s3, clock phase in either half, then a
       clean burst
     - as ``half_even``, and at least 95 % of the reports (rounded down)
       give ``dgd`` within the bound of the interface specification (9.4)
     - ``dgd`` error, clock phase, BER and re-seeds per burst
   * - ``pmd_zero``
     - four 128-cycle bursts without DGD, principal states on four axes,
       both clock halves
     - as ``pmd_even``
     - as ``pmd_even``
   * - ``pmd_pdl``
     - four 128-cycle bursts at 3 dB PDL, three at half a symbol of DGD and
       one at 0.3 symbol, Omega in the s2-s3 plane
     - OK with LOCKED, BER at most 1e-3, latency exact
     - as ``pmd_even``
   * - ``pmd_weak``
     - six 128-cycle bursts at half a symbol of DGD (one at 0.3 symbol), the
       second with a preamble confined to a point, the third and fourth
       with ``clk_line_min`` at 0xFFFF, so that every line is weak, and a
       valid context entry holding the model's clock phase for the fourth
       burst's ONU only
     - CLK_FALLBACK and the entry's clock phase on the fourth, no
       CLK_FALLBACK on the third (no valid entry, measured phase kept) and
       on the point preamble (no valid entry), elsewhere exactly where the
       model finds the line weak, the last two bursts as ``half_even``
       (Omega = 0 must not outlast the weak bursts)
     - as ``pmd_even``
   * - ``pmd_offset``
     - four half-symbol bursts with an even split at +2 GHz and -2 GHz,
       both halves and both signs of Omega
     - as ``half_even``
     - as ``pmd_even``
   * - ``pmd_reseed``
     - two 512-cycle half-symbol bursts (Omega in the s2-s3 plane, both
       halves), each with a singular verdict forced near payload cycle 300
     - OK, exactly one re-seed, no slip run, BER at most 1e-3 from payload
       cycle 340, no re-seed in the clean burst that follows
     - BER after the re-seed
   * - ``pmd_solver``
     - four 128-cycle half-symbol bursts at 32-cycle guards (solver at its
       latest), the first two with a singular verdict forced from their
       first LLR beat
     - no COLLISION flag, one re-seed in each forced burst and none in the
       others, BER at most 1e-3 (forced) and 1e-4
     - as ``pmd_even``
   * - ``pmd_trunc``
     - two pairs of 48-cycle half-symbol bursts at the tightest spacing, the
       first of each truncated at cycle 36 and lost after two quiet
       sub-blocks. In the second pair ``diverge_max`` is 0 from the
       truncation until t0 + 170 of the next burst
     - TRUNC on the first burst, the next burst OK with no re-seed in its
       report, BER at most 1e-4
     - re-seeds per burst
   * - ``pmd_reset``
     - four rounds: a half-symbol burst with an even split, reset 138, 153,
       166 and 170 cycles after its t0 (trial start, trial loads, full
       seeds, decision), then a grant and an ID read in the first cycle and
       a half-symbol burst with the other sign of Omega
     - as ``half_reset``
     - cycles to acceptance
   * - ``pmd_notrial``
     - ``trial_enable`` clear, three pairs of 128-cycle bursts at 0.3
       symbol of DGD and 32-cycle guards, ``diverge_max`` 0 for 28 cycles
       up to t0 + 130, t0 + 145 and t0 + 158 of the second burst
     - the second burst of each pair OK with LOCKED, no re-seed in its
       report, BER at most 1e-4
     - re-seeds per burst
   * - ``pmd_decided``
     - three rounds of a half-symbol burst with its trial and a burst at
       0.3 symbol of DGD along the same axis. In the first two
       ``trial_enable`` is cleared between the decision and the second
       burst's trial start. In the third the second burst follows after a
       16-cycle guard, so its trial is skipped
     - every burst as ``pmd_even`` (the burst without a trial must run at
       shift 0 on a seed without PMD)
     - as ``pmd_even``
   * - ``pmd_reset_early``
     - reset 200 cycles after the t0 of a 128-cycle half-symbol burst
       (window in the equalizer, LLRs leaving), grant in the first cycle
       and a half-symbol burst whose window opens 18 cycles after reset,
       the earliest that the grant rules allow
     - the later burst as ``half_even``, no assertion fails
     - cycles to acceptance, t0
   * - ``pmd_collide``
     - two rounds: a half-symbol burst along +s2, then a 48-cycle burst at
       0.3 symbol along -s2 and a clean 48-cycle burst started 56 or 64
       cycles after it, inside its PMD estimate, loss after two quiet
       sub-blocks
     - all OK with LOCKED, BER at most 1e-4 (stale PMD fields in the middle
       burst would leave 0.8 symbol of DGD)
     - as ``pmd_even``
   * - ``pmd_lowconf``
     - two 512-cycle bursts with a line-confined preamble (identity seed),
       0.05 symbol of DGD and a 45-degree Jones matrix, singular verdict
       forced near payload cycle 300, then a clean burst
     - LOW_CONF or SYNC_FAIL, exactly one re-seed, no slip run, and on a
       LOW_CONF burst a BER at most 1e-3 from payload cycle 340
     - BER after the re-seed
   * - ``pmd_estimate``
     - six 128-cycle bursts with DGD 0.15 to 0.45 symbol, random principal
       states
     - OK, LOW_CONFIDENCE or SYNC_FAIL, ``pmd_tau`` of the timing unit within
       0.1 symbol of the channel's DGD (five times the rms error of the
       PMD accuracy study at 14 dB, Ostuni-DSP Reference Model, 7.11), the
       principal state within 30 degrees of the model's estimate of the same
       burst as a line, because either clock half may be chosen, and no weak
       mark
     - DGD and state angle per burst
   * - ``offset_seed``
     - eight ONUs at +2 GHz or -2 GHz, half a symbol of DGD with an even
       split, both halves and both signs of Omega, ``offset_seed_enable``
       set and DISP_CFG programmed for the dispersion. Each ONU sends a
       first burst on an empty context and, after its write-back, a second
       burst on the same channel with the same fraction and half. The
       model receiver of the second burst holds the stored offset
     - the first burst as ``pmd_offset``, the context valid after it, and
       both bursts with the model's lock, FREQ_PRIOR clear, ``freq_acq``
       within one fine frequency step of the model's estimate and a BER
       of wrong signs at most twice the model receiver's. The second
       burst's clock phase is stepped by the group delay of the stored
       offset, within 0.05 symbol of the first burst's phase plus the step,
       and its latency is exact at the stepped phase
     - clock phases, stored offsets, frequency estimates, BER and SNR per
       burst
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
   * - ``ctx_fwd_match``
     - 48-cycle bursts, each of its own ONU with a valid entry and cut
       after 3 cycles, ``clk_line_min`` at 0xFFFF. One APB write of new gain
       and clock phase to CTX word 0 per burst, completing in one of the
       cycles t_detect - 4 to t_detect + 52. An offset whose write was held
       off by another table access is tried again on a new burst
     - the written gain and phase in the report when the write completes
       before t0 + 16 and t0 + 40, the armed ones when it starts after
       them, TRUNC and CLK_FALLBACK on every burst, every offset reached
     - offsets at which the armed gain and phase were reported
   * - ``ctx_fwd_handover``
     - 48-cycle bursts, each of its own ONU with an invalid entry,
       ``freq_prior_enable`` set. One APB write of the burst's frequency
       with the valid bit to CTX word 1 per burst, completing in one of the
       cycles t_detect + 146 to t_detect + 171, retried as in
       ``ctx_fwd_match``
     - OK with LOCKED, FREQ_PRIOR when the write completes before the
       earliest handover (t0 + 158) and no FREQ_PRIOR when it starts after
       the latest (t0 + 160), every offset reached
     - offsets without FREQ_PRIOR
   * - ``ctx_fwd_writeback``
     - 56 pairs of 48-cycle bursts, each pair of one ONU with an invalid
       entry and one channel, the second starting G cycles after the first
       ends (G = 210 to 265 at P = 8, 206 to 261 at P = 64),
       ``freq_prior_enable`` set and ``clk_line_min`` at 0xFFFF. APB reads
       of the entry bound the cycle of the first burst's write-back
     - all OK with LOCKED, no bit error and exact latency (the report
       fields are left to other tests), nothing taken from the entry by
       the first burst. The second shows CLK_FALLBACK when the write-back
       lands before its t0 + 40 and FREQ_PRIOR when it lands before its
       handover. The write-backs must fall on both sides of the allocation
     - write-back cycles against the second t0, values of G with a flag
       missing
   * - ``ctx_strobe``
     - APB writes to both CTX words with ``pstrb`` 0, each single byte and
       mixed strobes, each followed by reads of both words, on a written
       entry and on an entry never written. Then 13 bursts of their own
       ONUs, each with a valid entry and one partial write of one word
       completing from 6 cycles before to 6 cycles after the write-back
       cycle seen on a probe burst
     - only strobed bytes change. After each burst the entry holds the
       written-back gain, clock phase and frequency of the report, with the
       strobed bytes of the APB write on top when the write came last, and
       the writes fall on both sides of the write-back
     - write-back cycle of the probe, outcome per burst
   * - ``qam_llr``
     - the bursts of ``qam_clean`` and ``qam_mixed`` with the DP-16QAM
       bursts at Es/N0 16 dB, where the model receiver makes errors in
       every burst
     - as ``qam_clean`` and ``qam_mixed`` without the estimate bounds
     - BER of the RTL and of the model receiver per burst
   * - ``status_traffic``
     - 16 bursts of 48 cycles at 32-cycle guards, STATUS read back to back
       through the train, a capture armed ahead of it and cancelled while
       it fills
     - all OK, no COLLISION flag, every STATUS read without wait state,
       reserved bits zero and both levels at most 16, capture IDLE with
       no symbols after the cancel, reads that see a live window and both
       contexts busy
     - STATUS reads, reads with a live window and with both contexts busy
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
   * - ``pdl_long16_high_rot``
     - as ``pdl_long16_rot`` at Es/N0 22 dB, where the decision-directed
       loop runs at its full gain under rotation
     - as ``pdl_long`` with no re-seed, and the BER of wrong signs over the
       second half of each burst also at most twice the model receiver's
     - as ``pdl_long``
   * - ``pdl_long_cma``
     - as ``pdl_long`` at Es/N0 20 dB with ``dd_enable`` low, so the CMA
       runs over the whole payload at ``cma_shift``, and the model receiver
       with ``dd_enable`` low as well
     - as ``pdl_long16_high_rot``
     - as ``pdl_long``
   * - ``pdl_long16_cma``
     - as ``pdl_long_cma`` with DP-16QAM payloads, so the radius-directed
       loop runs from window cycle 32 to the end of the burst
     - as ``pdl_long16_high_rot``
     - as ``pdl_long``
   * - ``dv/tb/tests_macros.txt``
     - twelve tests of the default list (``smoke``, ``registers``,
       ``truncated``, ``min_spacing``, ``same_onu``, ``gain``,
       ``reset_mid``, ``ctx_prior``, ``qam_clean``, ``qam_mixed``,
       ``qam_same_onu`` and ``qam_llr``) on the layout configuration with
       the macro models of section 5.1 (``make test-macros-p8``, and
       ``make test-macros-p64`` by hand)
     - as in the default list
     -

Every test keeps the reset values of the detector thresholds (``DET_ON``
and ``DET_OFF``). ``acquisition``, ``penalty``, ``tracking``, their
DP-16QAM versions and the eight ``pdl_long`` tests run outside the default
list. Every ``pdl_long`` test stops at a cycle watchdog of 20,000 cycles
beyond its bursts and guards. The rotation rate of ``tracking`` and of the ``pdl_long`` tests is
scaled by P / 64 at P = 8, like the offsets.

In ``dc_offset`` and ``dc_step`` a window opens no earlier than 8 time
constants of the DC loop (8 x 2^dc_shift cycles) after the offsets change,
the reset ends or ``dc_enable`` is set. By the loop of the front-end
specification (DC removal) this leaves at most 0.03 LSB of the largest step
of the tests (72 LSB), which is below the FE LSB to which the estimate is
rounded. The SNR is compared with the model receiver's only at
``dc_shift`` 12. At ``dc_shift`` 4 the loop also removes the signal's own
content near zero frequency, and at P = 8 that lowers the reported SNR of
20 dB bursts by 0.6 to 1.9 dB without any offset. The 1 dB margin covers
the difference of up to 0.55 dB between the RTL's SNR and the model
receiver's that P = 64 shows on identical samples.

The two tests do not catch the following faults:

* a loop that settles more slowly than specified but leaves less than
  about 0.5 LSB per lane at the window. A loop at half the specified rate
  leaves 0.2 to 0.7 LSB in ``dc_offset``, and its residual passed a
  scratch run (7.14). ``dc_step`` does not compare the SNR and lets a
  larger residual pass
* an estimate that settles up to about 0.5 LSB from the lane mean, for
  example one rounded to the ADC LSB instead of the FE LSB
* the raising of shifts below 4 and the 5-cycle delay of the loop, which
  do not show after 8 time constants
* an offset that changes within a burst, and offsets near the ends of the
  8-bit range (the tests stay within 41 LSB)
* an estimate that is kept, though not subtracted, while ``dc_enable`` is
  low and used again when it is set, because the unremoved offsets place
  the same start either way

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
   * - Cycle of a context write
     - the ports do not show in which cycle of an APB write the table is
       written, nor exactly when a write-back lands. A written value must
       reach a use that follows the write's completion and must not reach a
       use that precedes its setup cycle, and between the two either value
       passes. t0 is t_detect plus the 8 cycles of the front end
       (Ostuni-DSP Receiver Microarchitecture, section 5), and the handover
       falls between t0 + 158 and t0 + 160 (section 4.1 there)
   * - Half a symbol in a fallback phase
     - the reported clock phase holds the half-symbol choice (8.3 of the
       interface specification), so a phase taken from the context is
       compared modulo half a symbol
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
   * - Stored offset in the model
     - the model receiver takes the burst's true offset in place of the
       context's value, which differs from it by the first burst's frequency
       error of a few MHz. That moves the rotation and the clock step far
       less than the tolerances. The expected step is computed from the
       true offset by the rule of DISP_CFG, and at P = 8 it is about 0.002
       symbol, so only the product build tests the group delay

5. Running
==========

``make test`` builds both sizes side by side into ``build/tb_p64`` and
``build/tb_p8`` and then runs the list in ``dv/tb/tests.txt`` on both at
once, each with half of ``TB_JOBS`` (the core count by default). The
stimulus knobs are compiled by ``dv/tb/tb.mk`` apart from the model archive
and linked into both builds. ``make test-acq``, ``make test-penalty`` and
``make test-tracking`` run the long target tests at P = 64, and ``make
test-acq16``, ``make test-penalty16`` and ``make test-tracking16`` run their
DP-16QAM versions, and ``make test-pdl-long`` runs the eight ``pdl_long``
tests two at a time. The penalty runs write their points to a file in the
log folder, and the model's BER script judges it with the limit of the
format (0.6 dB or 1.0 dB). ``dv/tb/run_tests.sh`` runs a list on one build,
prints each result and the figures, and ends with ``N passed, M failed``.
The seed is set with ``TB_SEED`` and applies to the model, the testbench
and Verilator's random initial state. The logs are written to ``logs/`` in the build folder, and
each holds a REPORT line per report, a MODEL line with the model's true
values for each burst, and LLR lines at the first and last beat of each
burst.

Every error of the testbench belongs to one check, and a failing test ends
its TEST line with the failed checks in sorted order
(``checks=latency,status``). An error that has no check of its own counts as
``general``. A line of ``dv/tests/known_failures.txt`` holds the test
(``tb_p8:`` or ``tb_p64:`` before it for one build only), the checks known
to fail (``checks=a,b``) and the reason. ``dv/tb/run_tests.sh`` reports a
failure as KNOWN, and does not exit non-zero for it, only when the TEST line
names its checks and every one of them is listed for that test. Any other
failure of a listed test fails the run, and so does a failure without a
result line or without named checks. The lines of cover points, proofs,
mutants and unit testbenches (``cover:``, ``formal:``, ``mutant:`` and
``unit:``) name no checks. The checks are given in the following table.

.. list-table::
   :header-rows: 1

   * - Check
     - Errors
   * - ``llr_order``
     - an LLR beat outside a burst, a burst that matches no pending grant
   * - ``llr_framing``
     - count, continuity, sideband, masks and flags of section 2.1
   * - ``llr_values``
     - range and zero slots
   * - ``llr_level_pair``
     - level pairs, or no pair to check
   * - ``latency``
     - latency of section 2.4
   * - ``ber``
     - bit errors above the burst's limit or the model receiver's count
   * - ``report_order``, ``status``, ``report_fields``, ``report_beats``
     - report order and presence, status and invalid code, reserved and
       empty fields, ``llr_beats`` against the stream
   * - ``t_detect``, ``locked``, ``gain``, ``clock_phase``, ``clock_line``,
       ``frequency``, ``evm_limit``, ``snr_from_evm``
     - report fields of section 2.2
   * - ``sync_fail_llr``, ``sync_fail_fields``
     - nonzero LLRs or monitor fields with SYNC_FAIL
   * - ``reset_ports``, ``report_stream``, ``report_slots``, ``time_base``
     - port checks of section 2.3
   * - ``apb``, ``hang``
     - PSLVERR or an access that never completes, reports missing at the
       end of a test
   * - ``dgd_bound``, ``pdl_bound``, ``freq_bound``, ``snr_evm_bound``,
       ``bounds_judged``
     - monitor estimates against their bounds, or no burst to judge
   * - ``monitor_registers``, ``monitor_counters``, ``counters``
     - monitor registers and counters against the reports, status and
       grant counters against the ports
   * - ``context``, ``freq_prior``, ``collision_flag``
     - context-table words, the FREQ_PRIOR flag, COLLISION at legal spacing
   * - ``hold_lock``, ``reseeds``, ``ber_late``
     - lock to the end of a burst, re-seed limit and second-half BER of the
       tracking and long-burst runs
   * - ``acquisition_target``
     - share of acquired bursts
   * - ``penalty``, ``penalty_judge``
     - penalty above the limit, or a curve that the script could not judge
   * - ``stimulus``, ``model``, ``unknown_test``
     - a DP-16QAM burst asked of the stimulus knobs, no bit count from the
       model, a test name that the testbench does not know
   * - ``general``
     - every other error

Where the monitor estimates are judged, at least 95% of the judged bursts
must meet the DGD, PDL and both frequency bounds together, and a shortfall
fails each of those checks that a burst missed. A shortfall of the bursts
within every bound fails ``snr_evm_bound`` when the SNR and EVM bounds alone
miss the share or when the other bounds meet it. A test passes exactly when
at least 95% of its bursts meet every bound. In the tracking and
long-burst runs a burst that loses lock fails ``hold_lock``, and its BER
cap, re-seeds and BER against the model count there as well. ``ber``,
``reseeds`` and ``ber_late`` judge only the bursts that held lock, so a
known loss of lock leaves them to fail on every other burst.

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

5.1 Layout configuration with RAM macros
----------------------------------------

The layout flow defines ``OSD_RAM_MACROS``, so the RAM wrappers build every
array over 4,096 bits from fakeram and fakeregfile macros. ``make
tb-p8-macros`` builds the top-level testbench in the same way at P = 8, with
the define and the macro models of ``syn/models``, into
``build/tb_macros_p8``. ``make test-macros-p8`` runs the list in
``dv/tb/tests_macros.txt`` on it and is part of ``make test``. The list
holds twelve tests of the default list that stream DP-QPSK and DP-16QAM
bursts through the delay line and read and write the context table. At
P = 8 the mapped arrays are the delay line (20 ``fakeram7_128x64``), the
context table (2 ``fakeram7_256x32``) and the tap regression store (12
``fakeregfile_64x64``).

The models behave as the platform's own behavioural models of the macros.
A one-port macro loads its read data with the addressed word in every
cycle with ``ce_in`` high, so a write cycle shows the word held before the
write, and its read data is X while ``ce_in`` is low. A register file loads
its read data at every ``rclk`` edge with ``ren_in`` high and returns the
old word when that word is written at the same edge, and its read data is
X while ``ren_in`` is low. The register-file models have the pins of the
macro's LEF and Liberty views, because the platform's Verilog of
fakeregfile has the one-port pins of fakeram. A write stores the word as
given. The platform's Verilog ORs the write data into the stored word
instead, which the models do not copy.

The build takes the X options of the other builds (``--x-assign unique``
and ``--x-initial unique``, run with ``+verilator+rand+reset+2``). Verilator
has two states, so an X on the read data becomes a value drawn once from
the seed, and a design that uses a macro's read port in a cycle without a
read gets a wrong word, which the LLR scoreboard and the report checker
see. An unknown address or write enable does not corrupt the array, as it
does in the platform model under a four-state simulator.

``make tb-p64-macros`` and ``make test-macros-p64`` build and run the same
list at P = 64. They are run by hand only and are not part of ``make test``
or CI. Every other build of the testbench, the unit testbenches, the
coverage build, the formal proofs and the mutant copies keep the
behavioural arrays of the wrappers.

The list was run at seed 1 (``make test-macros-p8 TB_JOBS=2``) on the RTL of
commit a46a5e1, and on a scratch copy of that RTL with the delay-line and
wrapper changes of commits cf7703e to cb23b24. The results are given in the
following table, with the number of bursts that show each error.

.. list-table::
   :header-rows: 1

   * - Test
     - RTL of a46a5e1
     - With cf7703e to cb23b24
   * - ``smoke``
     - FAIL, 2 of 4 bursts SYNC_FAIL, 3 with a wrong frequency, 2 with bit
       errors
     - PASS
   * - ``registers``
     - PASS
     - PASS
   * - ``truncated``
     - FAIL, 1 of 2 bursts with a wrong frequency and bit errors before the
       loss
     - PASS
   * - ``min_spacing``
     - FAIL, 5 of 16 SYNC_FAIL, 9 with a wrong frequency, 11 with bit errors
     - PASS
   * - ``same_onu``
     - FAIL, 1 of 6 SYNC_FAIL, 4 with a wrong frequency, 5 with bit errors
     - PASS
   * - ``gain``
     - FAIL, 2 of 6 SYNC_FAIL, 3 with a wrong frequency, 4 with bit errors
     - PASS
   * - ``reset_mid``
     - FAIL, 2 of 3 SYNC_FAIL, 1 with a wrong frequency
     - PASS
   * - ``ctx_prior``
     - FAIL, 1 of 2 SYNC_FAIL, both unlocked
     - PASS
   * - ``qam_clean``
     - KNOWN, 2 of 6 SYNC_FAIL, 4 with bit errors, LLR pairs off the scale
     - KNOWN, SNR and EVM bounds only
   * - ``qam_mixed``
     - KNOWN, 4 of 12 SYNC_FAIL, 8 with bit errors
     - KNOWN, SNR and EVM bounds only
   * - ``qam_same_onu``
     - KNOWN, 3 of 3 with bit errors
     - KNOWN, SNR and EVM bounds only
   * - ``qam_llr``
     - FAIL, 5 of 18 SYNC_FAIL, 9 with bit errors, LLR pairs off the scale
     - PASS

On a46a5e1 the wrong frequencies lie 0.015 to 0.017 turn per symbol from
the model's (0.0013 on one burst each of ``min_spacing`` and
``same_onu``), the bursts with bit errors have a BER of 0.16 to 0.52, and the
latency stays 224. The three ``qam_`` tests read KNOWN there, because the
known-failures file lists them by name for the SNR and EVM bound and
``run_tests.sh`` takes any failure of a listed test as known. With the
changes every result, report, figure and LLR line of the twelve tests equals
that of the behavioural P = 8 build of the same RTL.

The P = 64 list was run once by hand on each of the two trees
(``make test-macros-p64 TB_JOBS=2``, seed 1). On a46a5e1 it passed
``registers`` only. Of the 78 reports of the other eleven tests, 76 came
with bit errors (BER 0.20 to 0.61) and 21 lacked LOCKED. With the changes
it passed nine, and the three ``qam_`` tests failed on the SNR and
EVM bound alone, as listed. Each P = 64 build took about 6 minutes at
``TB_JOBS=2``, with most C++ objects served by the compiler cache, and
Verilator allocated 1.8 GB.

6. Coverage
===========

6.1 Code coverage
-----------------

``make coverage`` builds the top-level testbench and the unit testbenches of
the Stokes estimator (solver and whole unit), the frequency estimator, the
tap update and the carrier recovery at P = 8 with Verilator's line coverage
(``--coverage-line``) and user coverage (``--coverage-user``). It runs the
default list of ``dv/tb/tests.txt`` and the unit tests at ``TB_SEED`` 1,
merges the databases with ``verilator_coverage`` and judges the result with
``dv/coverage/osd_cov_report.py``. Each top-level test writes its own
database, named after the test by ``osd_cov_database``. The report, a table
per unit and the hit count of every cover point are written to
``build/cov/summary.txt``, the uncovered lines and branches to
``build/cov/missed.txt`` and annotated sources to ``build/cov/annotate``.
When ``test`` and ``coverage`` run in one make, as in ``.ci/run``, the P = 8
default list and the P = 8 unit tests (all but the Stokes solver bench) run
on the coverage builds only, and their results count for ``test`` as well.
The cover modules are read after the testbench sources, because Verilator
5.052 no longer finds the testbench's mailbox class when a covergroup is
read ahead of it.

P = 8 is measured because both builds elaborate the same statements. No
generate branch of ``rtl/`` selects logic by P, and the only ones that
depend on it are elaboration checks, so every line and branch of the
product build exists at P = 8, where the builds are smaller and the tests
run faster. A branch that only the product build could reach would have no
coverage point at P = 8, and none was found.

The figures count the points of files under ``rtl/`` only, so the
testbenches and checker modules are left out. Verilator 5.052 gives two
kinds of point, and they are counted as follows:

* Lines are the source lines of every line and branch point. A line is
  covered when a point that holds it was hit, as in the lcov output of
  ``verilator_coverage``.
* Branches are Verilator's branch points, the two arms of every ``if`` and
  of every conditional operator. Case items are line points in Verilator
  and count as lines.

Points of one source position in several builds or parameter sets are
added. The check fails below 90% of the lines or of the branches. It also
fails when a run left no database or an exclusion no longer matches its
source line.

6.2 Exclusions
--------------

Every exclusion is a row of ``dv/coverage/exclusions.txt`` with its reason.
A row names a file, a line range, the kind of point and a text that must
appear on its first line, so a row that no longer matches the source fails
the check. The rule for arms ending in ``return`` is one row that applies to every
file. The classes of exclusion are given in the following table.

.. list-table::
   :header-rows: 1

   * - Class
     - Reason
   * - arms ending in ``return``
     - Verilator 5.052 increments the counter of an ``if``, ``else`` or
       case arm after the arm's last statement, which a ``return`` skips,
       so such an arm never counts even where it runs. These arms are not
       measured.
   * - constant functions
     - functions evaluated only at elaboration, for parameters and
       constant tables, never run in simulation
   * - constant conditions
     - an arm whose condition is fixed by parameters, among them the one
       arm of the tap update that is taken at P = 64 only
   * - unreachable defaults
     - the default arm of a case whose selector can take no value outside
       the listed items (a reset state register assigned only listed
       states, or a full-range address or mode)

6.3 Cover points
----------------

The cover points are covergroups and cover properties in checker modules
bound into the design (``dv/coverage/osd_cov_*.sv``). They are built into
the coverage builds only. ``osd_cov_tap`` is also bound into the tap-update
unit testbench, so its re-seed and trial points count the unit cases as
well. The report prints the hit count of each, and a cover point that is
never hit fails the check unless it is listed in
``dv/tests/known_failures.txt`` as ``cover:<name>``. The cover points are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counts
     - Reached by
   * - ``cg_report.cp_status``
     - a report of each status 0 to 7
     - status tests
   * - ``cg_report.cp_fmt``
     - a report of each format
     - ``smoke``, ``qam_clean``
   * - ``cg_report.cp_invalid``
     - every invalid code in use (1, 3, 4 and 5)
     - ``invalid``
   * - ``cg_report.cp_locked`` to ``cp_freq_prior``
     - a report with each flag set
     - status tests, ``qam_same_onu``
   * - ``cg_report.cp_reseeds``
     - a report with and without re-seeds
     - ``reseed``
   * - ``cg_format_order.cp_order``
     - received bursts back to back in each order of the two formats
     - ``qam_mixed``
   * - ``cg_trial.x_trial``
     - trial outcome 0 or h for h = -1 and +1
     - ``half_even``, ``half_skew``
   * - ``osd_cov_tap.c_trial_unconfident``
     - a trial seeded without a confident estimate
     - ``low_conf``
   * - ``cg_reseed.cp_cause``, ``cp_phase``, ``cp_stored``
     - a re-seed started by a singular or a diverging response, in each
       loop phase of each format, with and without a stored healthy
       response
     - ``reseed``, ``half_reseed``, tap-update unit cases
   * - ``osd_cov_tap.c_reseed_*``
     - a re-seed held off, disabled, aborted by a trial or handover, and
       loaded before and within the payload
     - as above
   * - ``cg_cap_arm``, ``cg_cap_start``, ``cg_cap_filled``
     - the capture buffer armed, started and filled in each selection
       (next, ONU, tag, status)
     - capture tests
   * - ``osd_cov_capture.c_*``
     - a status mismatch that re-arms, a full buffer, a cancel while
       capturing, an arm and a read of a filled buffer
     - capture tests, ``status_traffic``
   * - ``osd_cov_reports.c_slots_full``
     - all 16 report slots reserved
     - ``rpt_backpressure``
   * - ``osd_cov_reports.c_access_after_reset``, ``c_reserve_after_reset``
     - an APB access and a grant in the first two cycles after reset
     - ``reset_mid``, ``half_reset``
   * - ``osd_cov_reports.c_both_ctx_busy``
     - both acquisition contexts busy
     - ``collision_context``
   * - ``osd_cov_reports.c_ctx_wait``, ``c_ctx_write``, ``c_pslverr``,
       ``c_partial_strobe``
     - context-table wait states and writes, PSLVERR, partial strobes
     - ``registers``, ``ctx_strobe`` (wait states, writes and partial
       strobes)
   * - ``osd_cov_reports.c_access_*``, ``c_write_burst_live``,
       ``c_status_read_live``
     - a register access completing while a burst is live, while both
       contexts are busy, while a report beat is offered, in the cycle of a
       grant reservation and in the cycle of a report fill
     - ``status_traffic``, register and capture tests under traffic
   * - ``osd_cov_reports.c_ctx_write_back``
     - a context-table access while a write-back is offered
     - ``ctx_fwd_writeback``, ``ctx_strobe``
   * - ``osd_cov_reports.c_cap_data_busy``, ``c_cap_data_read``
     - a capture data read while capturing and a capture read while a burst
       is live
     - ``cap_read_busy``
   * - ``osd_cov_reports.c_clear_measured``
     - a counter clear in the cycle of a measured burst
     - ``mon_clear_race``
   * - ``osd_cov_reports.c_fill_both``
     - a sequencer and a monitor fill in one cycle
     - none yet
   * - ``osd_cov_reports.c_reserve_pop``
     - a reservation in the cycle a report leaves
     - ``ctx_fwd_writeback``, once at seed 1 through the sink's random
       backpressure, with no stimulus aimed at it

The test plan's other cover points have no counter. Each is reached by the
stimulus of the test named in the following table, which checks its
outcome.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - start at every sub-block of a cycle at P = 64 and every sample phase at
       P = 8
     - ``min_spacing``
   * - partial first and last beats at several lane offsets
     - ``smoke`` and ``min_spacing``
   * - two bursts of one ONU within one write-back delay
     - ``same_onu``
   * - 20 dB power step between bursts
     - ``gain``
   * - placement 15 to 16 symbols early and late
     - ``half_limits``
   * - reset between t0 + 138 and t0 + 171
     - ``half_reset``
   * - payload and preamble jobs in the Stokes solver together
     - ``half_solver``
   * - DP-16QAM burst after a DP-QPSK burst of the same ONU, and a
       write-back forwarded into an armed grant
     - ``qam_same_onu``
   * - DP-16QAM LLRs at the burst's scale and at a fixed scale
     - ``qam_clean``

6.4 Results
-----------

``make coverage`` was run at seed 1 by ``.ci/run`` of commit 3b29770, and
the per-unit figures after the exclusions are given in the following
table. The line and branch targets are met on the whole RTL. The Stokes
estimator's lines are low because the generated PDL table has one case item
per entry and the stimulus reaches only the entries of the PDL range of the
tests (up to 3 dB). The table is counted, because its entries are
reachable.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Excluded lines, branches
   * - burst_seq
     - 723 of 730 (99.0%)
     - 276 of 286 (96.5%)
     - 3, 4
   * - carrier
     - 989 of 994 (99.5%)
     - 179 of 181 (98.9%)
     - 19, 15
   * - common
     - 11 of 11 (100%)
     - 8 of 8 (100%)
     - 30, 4
   * - demapper
     - 99 of 99 (100%)
     - 25 of 25 (100%)
     - 5, 5
   * - freq
     - 661 of 661 (100%)
     - 66 of 66 (100%)
     - 15, 4
   * - frontend
     - 192 of 200 (96.0%)
     - 44 of 47 (93.6%)
     - 18, 5
   * - mimo
     - 178 of 178 (100%)
     - 29 of 29 (100%)
     - 3, 1
   * - monitor
     - 674 of 680 (99.1%)
     - 182 of 188 (96.8%)
     - 3, 2
   * - regfile
     - 303 of 303 (100%)
     - 72 of 72 (100%)
     - 1, 0
   * - stokes
     - 1,171 of 1,456 (80.4%)
     - 185 of 187 (98.9%)
     - 19, 5
   * - tap_update
     - 1,320 of 1,335 (98.9%)
     - 260 of 265 (98.1%)
     - 32, 21
   * - timing
     - 444 of 450 (98.7%)
     - 127 of 133 (95.5%)
     - 3, 13
   * - total
     - 6,765 of 7,097 (95.3%)
     - 1,453 of 1,487 (97.7%)
     - 151, 79

``osd_top`` holds no statement with a coverage point. Outside the PDL table
the uncovered lines are mostly saturation arms of datapath clamps that the
stimulus does not drive into. In the sequencer they are the handover taken
straight from a live context without the handover register, a seed taken
from a Stokes result in the cycle of its arrival, detector counts above the
sub-block limit and a saturated carry of the run counter.

Of the 88 cover points, 84 were hit. The 4 that were never hit are listed
in ``dv/tests/known_failures.txt`` and reported as KNOWN, and they are given
in the following table.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Missing stimulus
   * - ``cg_reseed.cp_stored.none``
     - a re-seed before the first healthy check of a burst
   * - ``osd_cov_reports.c_cap_data_read``
     - a capture read while a burst is live
   * - ``osd_cov_reports.c_fill_both``
     - a sequencer and a monitor fill in one cycle
   * - ``osd_cov_tap.c_reseed_load_preamble``
     - a re-seed load before payload window cycle 32

``osd_cov_reports.c_ctx_write_back`` is hit by ``ctx_fwd_writeback`` and
``ctx_strobe``. ``osd_cov_reports.c_reserve_pop`` is hit once, by
``ctx_fwd_writeback`` through the sink's random backpressure at seed 1, and
no test aims at it, so another seed may leave it unhit.

The directed test ``status_traffic`` was added for the cover points of
register accesses that meet traffic, and it reached four that no other test
reached. It raised no line or branch figure.

The P = 8 default list gives the same TEST, FIGURE and REPORT lines on the
coverage build as on the plain build for all 46 tests at seed 1 (before
``status_traffic`` was added), since both
are built with the same assertion and timing options. The coverage build
takes about 1.6 times the CPU time of the plain build for the list (74 s
against 47 s over all tests, both on a loaded host).

7. Results
==========

7.1 Integrated tree with the PMD estimator and seed
---------------------------------------------------

The integrated tree holds the PMD estimator, the PMD seed engine with the
revised half-symbol trial, the decision-directed loop of delay 38 with the
PDL step scale and the merged reference model. The P = 8 default list was
run at seed 1 on the layout build (``make tb-p8 TB_JOBS=3``, then
``dv/tb/run_tests.sh -j 3 build/tb_p8 dv/tb/tests.txt``). The P = 64 build,
its default list and the target tests were not run for this section, nor
were lint, coverage and the mutants. The results are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Result at P = 8
   * - default list
     - 55 of 62 pass, the other 7 fail as listed (KNOWN)
   * - ``half_spacing``, ``half_solver``, ``monitor_freq``, ``pmd_even``,
       ``pmd_reseed``, ``pmd_solver``, ``pmd_trunc``
     - PASS. These failed on the tree with the fall-back PMD estimate and
       left the known failures.
   * - ``monitor_short``
     - FAIL, 17 of 20 bursts within every bound (19 required), with bounds
       missed on SNR (2 bursts), EVM (2) and frequency (1)
   * - ``qam_clean``, ``qam_mixed``, ``qam_same_onu``
     - FAIL, no DP-16QAM burst meets the SNR bound (receiver floor)
   * - ``half_reseed``
     - FAIL, one slip run after the re-seed and BER 2.07e-2 after the turn
       (1e-3 allowed)
   * - ``pmd_weak``
     - FAIL, no CLK_FALLBACK with ``clk_line_min`` at 0xFFFF and none on
       the point preamble where the model finds the line weak, every other
       burst OK with BER 0. PASS after the test change below.
   * - ``pmd_reset_early``
     - FAIL, the half-symbol burst 18 cycles after reset reported MISSED.
       PASS after the test change below.

Both failures lay in the tests. In ``pmd_weak`` no burst's ONU had a valid
context entry, and without one the measured phase is kept and CLK_FALLBACK
stays clear (interface specification, section 11). The test now gives the
fourth burst's ONU an entry with the model's clock phase, and that burst
reports CLK_FALLBACK with the entry's phase (0.880). In ``pmd_reset_early``
the burst was added to the ADC stimulus only after the register setup, by
which time its first samples were past, so the detector placed its start
after the window. The burst is now added before the setup. With both
changes the default list passed 57 of 62 at seed 1, the other 5 failing as
listed (``make tb-p8 TB_JOBS=2``, then ``dv/tb/run_tests.sh -j 2 -s 1
build/tb_p8 dv/tb/tests.txt``).

The unit testbenches of the same tree are given in the unit verification
document. The tap update's re-seed fails there at both sizes, and its CMA
steps at P = 64 differ from the bit-exact model.

7.2 Loop delay 38 and the PDL step scale
----------------------------------------

The design of commit 62dd7ec, with the decision-directed error at the raw
carrier phase (loop delay 38), the PDL step scale and the verdict epochs, was
run at seed 1 on the layout build (``make TB_JOBS=2 tb-p8``) with this
testbench and the reference model of the same delay and scale. The long tests were run by ``dv/tb/run_tests.sh -s 1
build/tb_p8`` with the tests of ``make test-pdl-long``, whose rotation rate is
scaled by P / 64. The product build was not run for these results, because
other product builds occupied the host for the whole window of the run. The
unit testbenches ran at both sizes (``make test-unit-tap-update-p8``,
``-p64`` and ``make test-unit-carrier-p8``, ``-p64``, seed 1). The results
are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Result at P = 8
     - Figures
   * - ``stale_verdict``
     - PASS
     - no re-seed in the report of any burst of the three pairs
   * - ``pdl_long_cma``
     - PASS
     - 10 of 10 held, no re-seed, no bit error
   * - ``pdl_long16_cma``
     - PASS
     - 10 of 10 held, no re-seed, BER 4.7e-5 to 2.2e-3, within the model
       receiver's on every burst
   * - ``pdl_long16_high_rot``
     - FAIL
     - 9 of 10 held, no re-seed. The tenth burst (DGD 0.249 symbol) takes
       one pilot-corrected slip, and the model receiver loses it as well.
   * - ``pdl_long_high``
     - PASS
     - 10 of 10 held, no re-seed, no bit error, where an earlier design lost
       every burst of a shorter control run at P = 8 (7.4)
   * - ``pdl_long``, ``pdl_long_rot``
     - FAIL
     - 1 and 0 of 10 held, no re-seed, BER within the model receiver's on
       every burst, one burst ends in SYNC_FAIL
   * - ``pdl_long16``, ``pdl_long16_rot``
     - FAIL
     - 0 of 10 held with 2 to 15 slip runs each, no re-seed, BER within the
       model receiver's on every burst, four bursts of ``pdl_long16`` above
       3e-2
   * - tap update unit testbench
     - PASS, and PASS at P = 64
     - 591 checks at each size, every step bit-exact with the PDL scale of
       each burst
   * - carrier unit testbench
     - PASS, and PASS at P = 64
     - 2,335 checks (1,039 at P = 64), ``err`` 21 cycles after ``in``
   * - default list
     - 42 of 47
     - the four listed failures, and ``monitor_freq`` with 36 of 39 bursts
       within both frequency bounds (37 required). The third burst outside
       (grant 20, 0.129 turns per symbol off) keeps the estimate of the
       earlier design, which reported it without LOCKED, but is now reported
       LOCKED with no slip. The reference model loses it.

At P = 8 the long tests at the tracking points fail on the model receiver's
own errors (the layout build's weaker DP-16QAM search, design-review R-13),
and they are judged at P = 64 only. No burst of any long test re-seeds.

7.3 Loop delays 14 and 44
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

7.4 Long bursts with PDL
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

7.5 DP-16QAM tests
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

7.6 Earlier results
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

7.7 PMD seed and trial tests
----------------------------

The PMD tests were run at seed 1 by ``dv/tb/run_tests.sh -s 1`` on builds
of this tree at both sizes, whose timing unit still gives the fall-back PMD
estimate (``pmd_weak`` set, Omega = 0) on every burst while the tap update
and the sequencer carry the revised trial. The model's predictions in these
runs are those of the receiver without PMD in the seed. The P = 64 build
held an earlier ``pmd_lowconf`` that did not yet allow SYNC_FAIL. The
results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - P = 64
     - P = 8
   * - ``pmd_zero``, ``pmd_pdl``, ``pmd_offset``, ``pmd_reset``,
       ``pmd_notrial``, ``pmd_decided``, ``pmd_collide``
     - PASS, every burst OK and LOCKED with latency 224 and BER 0, report
       ``dgd`` within 0.057 symbol of the model's DGD, no re-seed in a
       burst that follows a forced or stale verdict
     - PASS, as at P = 64 (``dgd`` within 0.052 symbol)
   * - ``pmd_even``
     - PASS, ``dgd`` within 0.025 symbol
     - FAIL, one burst of six at half a symbol lost (clock phase on the
       other half, BER 0.50), the others BER 0
   * - ``pmd_trunc``
     - PASS, no re-seed in the reports of the bursts that follow
     - FAIL, the bursts after the truncated ones lost (clock phase on the
       other half), no re-seed in any report
   * - ``pmd_solver``
     - PASS, one re-seed in each forced burst
     - FAIL, two of four bursts lost (one also lost by the model receiver)
   * - ``pmd_weak``
     - FAIL, no CLK_FALLBACK with ``clk_line_min`` at 0xFFFF
     - FAIL, as at P = 64, and one later burst lost
   * - ``pmd_reseed``
     - FAIL, BER 1.83e-3 and 5.30e-2 after the re-seed
     - FAIL, BER 1.12e-3 and 1.79e-3 after the re-seed, report ``dgd``
       0.705 and 0.649 symbol at a DGD of 0.5
   * - ``pmd_reset_early``
     - FAIL, the burst 18 cycles after reset reported MISSED
     - FAIL, as at P = 64
   * - ``pmd_lowconf``
     - FAIL (earlier test), both bursts SYNC_FAIL with one re-seed
     - PASS, both bursts SYNC_FAIL with one re-seed, so the re-seed BER is
       not judged

The unit benches gave the following (``make test-unit-tap-pmd-p8``,
``make test-unit-tap-pmd-p64`` and ``make test-unit-pmd-p8``, seed 1). The
seed bench passed all 26 cases at both sizes,
every load bit-exact against the model's seed engine at its specified
cycle. The estimate bench on this tree saw the fall-back on every burst. Run on the
RTL of the timing branch with ``PMD_SRC``, every ``pmd_tau`` and p agreed
with the model's estimator, and ``acq.pmd_valid`` came at t0 + 72 instead of
t0 + 70.

7.8 Target runs with the PMD estimator
--------------------------------------

The target tests were run at seed 1 on commit 2db7c62, which holds the PMD
estimator, the PMD seed, the revised half-symbol trial, the decision-directed
loop of 38 cycles with the PDL step scale, and the reference model of the
same settings, so the per-burst predictions and the model receiver's BER
come from the model of this tree. The product build was made once with
``nice -n 5 make tb-p64 TB_JOBS=4`` (16 minutes on a loaded host), and every
make target below ran on it side by side, the longest (``make
test-tracking16``) in 34 minutes. Lint, elaboration, the unit
testbenches, the P = 8 runs and the mutants were not run. The results are
given in the following table, with the requirements' target beside each
figure.

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - Target
     - Result
     - Figures
   * - ``acquisition``
     - ``make test-acq``
     - at least 99% of 500 bursts at 7 dB
     - met, test FAIL on latency
     - 498 of 500 bursts (99.6%) locked without a slip. The model predicts
       499 and agrees on 499. Frequency error 2.4 MHz rms, gain error
       0.10 dB rms. The test fails on one burst (grant 374, DGD 0.345
       symbol), delivered LOCKED without a slip on a grid about one sample
       from the model's clock phase, so 224 to 225 cycles at the true centre.
   * - ``acquisition16``
     - ``make test-acq16``
     - at least 99% of 500 bursts at 14 dB
     - met, test PASS
     - 499 of 500 bursts (99.8%) locked without a slip. The model predicts
       500 and agrees on 499. Frequency error 1.6 MHz rms, gain error
       0.06 dB rms.
   * - ``tracking``
     - ``make test-tracking``
     - no loss of lock at 1 Mrad/s and 8 dB
     - met, test PASS
     - 50 of 50 bursts of 4,095 cycles held lock with no slip run, BER
       7.8e-3 to 1.0e-2 (8.7e-3 over all bursts).
   * - ``tracking16``
     - ``make test-tracking16``
     - no loss of lock at 1 Mrad/s and 15 dB
     - missed, test FAIL
     - 45 of 50 bursts held lock. Three at DGD 0.39 to 0.49 symbol lost it
       with 54 to 68 reported slips and BER 0.15 to 0.22, and the model
       receiver loses them as well. Two at DGD 0.45 and 0.49 had a slip run
       without a reported slip where the model receiver holds.
   * - ``penalty``
     - ``make test-penalty``
     - within 0.6 dB of theory at BER 1e-3
     - met, test PASS
     - 0.576 dB at BER 1e-3 (theory 9.80 dB). BER 4.4e-3, 1.6e-3, 4.4e-4
       and 1.1e-4 at 9 to 12 dB.
   * - ``penalty16``
     - ``make test-penalty16``
     - within 1.0 dB of theory at BER 1e-3
     - missed, test FAIL
     - 1.77 dB at BER 1e-3 (theory 16.54 dB). BER 6.1e-3, 2.9e-3, 1.4e-3,
       5.0e-4 and 2.2e-4 at 16 to 20 dB.

The long bursts at 3 dB PDL of ``make test-pdl-long`` (seed 1, two tests at
a time) have no target figure of their own. Each test holds 10 bursts of
4,095 cycles, and a burst is held when it ends OK and LOCKED with no slip
run and no reported slip. The results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Conditions
     - Result
     - Figures
   * - ``pdl_long``
     - DP-QPSK, 8 dB
     - FAIL
     - 9 of 10 held, no re-seed. The tenth (DGD 0.221 symbol) takes one
       reported slip, and the model receiver loses it as well.
   * - ``pdl_long_rot``
     - DP-QPSK, 8 dB, 1 Mrad/s
     - FAIL
     - 9 of 10 held, no re-seed. The tenth (DGD 0.121 symbol) takes one
       reported slip where the model receiver holds.
   * - ``pdl_long_high``
     - DP-QPSK, 20 dB
     - PASS
     - 10 of 10 held, no re-seed, no bit error (5 of 10 and 9 re-seeds
       on the tree of 7.2)
   * - ``pdl_long_cma``
     - DP-QPSK, 20 dB, ``dd_enable`` low
     - PASS
     - 10 of 10 held, no re-seed, no bit error
   * - ``pdl_long16``
     - DP-16QAM, 15 dB
     - FAIL
     - 8 of 10 held, no re-seed. Each of the other two (DGD 0.249 and 0.221
       symbol) has one slip run, and the model receiver loses both.
   * - ``pdl_long16_rot``
     - DP-16QAM, 15 dB, 1 Mrad/s
     - FAIL
     - 6 of 10 held. Three bursts lose lock with 45 to 109 reported slips,
       5 re-seeds in all and BER 0.14 to 0.31, and one has a slip run. The
       model receiver loses the same four.
   * - ``pdl_long16_cma``
     - DP-16QAM, 20 dB, ``dd_enable`` low
     - FAIL
     - 7 of 10 held, no re-seed. Each of the other three has one slip run
       (one of them reported), and the model receiver loses the same three.
   * - ``pdl_long16_high_rot``
     - DP-16QAM, 22 dB, 1 Mrad/s
     - FAIL
     - 9 of 10 held, no re-seed. The tenth (DGD 0.221 symbol) has one slip
       run without a reported slip, and the model receiver loses it as well.

In every test the BER of each burst is within twice that of the model
receiver on the same samples.

The default list was run on the same build by ``dv/tb/run_tests.sh -j 2 -s 1
build/tb_p64 dv/tb/tests.txt``, and 54 of its 62 tests passed. The failures
are given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Result at P = 64
   * - ``monitor_short``
     - FAIL, 17 of 20 bursts within every bound (19 required), as listed
   * - ``qam_clean``, ``qam_mixed``, ``qam_same_onu``
     - FAIL, no DP-16QAM burst within the SNR bound, as listed
   * - ``pmd_weak``
     - FAIL, no CLK_FALLBACK with ``clk_line_min`` at 0xFFFF, and none on
       the point preamble where the model finds the line weak
   * - ``pmd_reset_early``
     - FAIL, the burst 18 cycles after reset reported MISSED
   * - ``half_reseed``
     - FAIL, one slip run after the re-seed and BER 1.94e-2 after the turn
       (1e-3 allowed), where the model predicts lock
   * - ``pmd_solver``
     - FAIL, burst 0 has one slip run after its re-seed and BER 8.2e-3
       (1e-3 allowed), where the model predicts lock. The other three bursts
       have no bit error.

``pmd_reseed`` and ``pmd_lowconf``, which failed at P = 64 in the PMD seed
and trial tests (7.5), now pass.

After the test changes of 7.1, ``pmd_weak`` and ``pmd_reset_early`` were run
alone at P = 64 (``make tb-p64 TB_JOBS=2``, then ``dv/tb/run_tests.sh -j 2
-s 1 build/tb_p64 pmd_weak pmd_reset_early``), and both passed. The fourth
burst of ``pmd_weak`` reported CLK_FALLBACK with the entry's phase (0.880),
and every burst of both tests was received with BER 0. The rest of the
default list was not rerun at P = 64.
7.9 Target runs on commit ec3c735
----------------------------------

The target runs of 7.8 were repeated at seed 1 on commit ec3c735, which
adds the tap update's sign-extended products, the PMD estimate valid at
t0 + 70 and the context table's order of a write-back and an APB write.
The product build was made once with ``make tb-p64 TB_JOBS=2``, and the
seven make targets ran on it with at most three simulations at a time. The
results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
     - Figures
   * - ``make test-acq``
     - met, test FAIL on latency
     - 498 of 500, the model predicts 499 and agrees on 499, grant 374 off
       the model's grid by one sample
   * - ``make test-acq16``
     - met, test PASS
     - 499 of 500, the model predicts 500 and agrees on 499
   * - ``make test-penalty``
     - met, test PASS
     - 0.576 dB
   * - ``make test-penalty16``
     - missed, test FAIL
     - 1.77 dB
   * - ``make test-tracking``
     - met, test PASS
     - 50 of 50, BER 8.7e-3
   * - ``make test-tracking16``
     - missed, test FAIL
     - 45 of 50, the same five bursts lost
   * - ``make test-pdl-long``
     - two PASS, six FAIL
     - the counts of 7.8, with the same lost bursts

Every count, BER point, frequency and gain error and lost burst equals the
figure of 7.8, so the changes since 2db7c62 moved no result of these runs
at seed 1. The acquisition runs took about 11 minutes each, ``tracking``
18 minutes and ``tracking16`` 46 minutes on a host at a load of 25 to 35.

7.10 Stored-offset seed test
----------------------------

``offset_seed`` was run by ``dv/tb/run_tests.sh`` on commit ec3c735 and on
a scratch merge of it with the branch that builds the correction, with
the model receiver of the second bursts in the bit-exact stored-offset mode
of that branch. The tolerance of the clock step, 0.05 symbol, was checked
on tuning seeds 101 and 102 at P = 8, where the step between the two bursts
of an ONU scattered by 0.01 symbol at most, and by 0.02 symbol at most at
P = 64 (seed 101). The results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Tree
     - Build
     - Seeds
     - Result
   * - ec3c735
     - P = 8
     - 1, 101, 102
     - FAIL, PSLVERR on the DISP_CFG write and no other error, every burst
       OK, LOCKED and error-free
   * - merge with the correction
     - P = 8
     - 1, 2, 101, 102
     - PASS, every burst OK, LOCKED and error-free, ``freq_acq`` equal to
       the model's estimate or one fine step from it
   * - merge with the correction
     - P = 64
     - 1, 101
     - PASS, as at P = 8. The clock phase of every second burst is stepped
       by 0.120 to 0.159 symbol against its first burst at +2 GHz and by
       -0.149 to -0.130 symbol at -2 GHz, where 0.1395 and -0.1395 are
       expected. The reported SNR of the second bursts is 18.1 to 18.5 dB
       against 17.6 to 18.2 dB for the first bursts (seed 1)

The step at P = 8 is 0.002 symbol, so the runs at that size do not test the
group delay. Neither size tells a missing rotation apart, because at Es/N0
20 dB the second bursts on ec3c735, which have no correction, pass every
check but the register write at P = 8, and the rotation alone costs no bit
and no lock. The test was not run at P = 64 on ec3c735, where the missing
step of 0.14 symbol would fail the 0.05-symbol check.

7.11 Merged tree
----------------

The tree that adds the turned re-seed, the stored-offset seed, the split
tap update, the lane modules of the equalizer, the frequency search and the
blind phase search, and the test changes of 7.1 was run through
``.ci/run`` from a clean clone with an empty HOME on a shared host. Both
default lists passed 59 of 63 tests at seed 1. ``monitor_short`` failed on
the SNR and EVM bounds (17 of 20 bursts within every bound, 19 required) and
``qam_clean``, ``qam_mixed`` and ``qam_same_onu`` on the SNR bound, at both
sizes and all listed. ``half_reseed``, ``pmd_solver``, ``pmd_weak``,
``pmd_reset_early`` and ``offset_seed`` passed at both sizes. Coverage was
94.9% of lines and 97.1% of branches at P = 8, with 82 of 88 cover points
hit, and the six formal proofs of the default list passed.

7.12 Known failures tied to their checks
----------------------------------------

The testbench names the check of every error, and the known failures list
the checks of each test (section 5). The runs below were made at seed 1 on
the tree of commit 73965af and, for the tree before the change, on commit
a46a5e1 with its own ``run_tests.sh`` and ``known_failures.txt``. The
testbenches were built with ``make tb-p8 TB_JOBS=2`` and ``make tb-p64
TB_JOBS=2``, and every list ran through ``dv/tb/run_tests.sh -j 2``. The
default lists are given in the following table.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - P = 8 default list, a46a5e1
     - 61 passed, 4 failed, the four reported KNOWN, exit status 0
   * - P = 8 default list, 73965af
     - 61 passed, 4 failed, exit status 0. ``monitor_short``,
       ``qam_clean``, ``qam_mixed`` and ``qam_same_onu`` are KNOWN with
       ``checks=snr_evm_bound`` alone. Every REPORT, MODEL, LLR and FIGURE
       line of the 65 logs equals that of a46a5e1.
   * - P = 64 default list, 73965af
     - 61 passed, 4 failed, the same four KNOWN with
       ``checks=snr_evm_bound`` alone, exit status 0. ``monitor_short``
       holds 20 of 20 bursts within the DGD, PDL and frequency bounds and
       17 within the SNR and EVM bounds (19 required). The P = 64 list of
       a46a5e1 was not run.

A failure of any other check of the four tests was made in two ways. A
shell script in the build folder stood in for the testbench binary and
printed, for each of the four tests, the ERROR and TEST lines of a design
whose LLRs leave 230 cycles after the ADC and whose last beat has no
``llr_tlast``, on top of the SNR and EVM bound failure. Two copies of the
testbench were also built in the build folder, one expecting a latency of
230 cycles and one that flags every ``llr_tlast`` it sees. The results are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Failed checks
     - ``run_tests.sh`` of a46a5e1
     - ``run_tests.sh`` of 73965af
   * - stand-in, latency 230 and no ``llr_tlast``
     - ``latency``, ``llr_framing``, ``snr_evm_bound``
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1
   * - stand-in, latency 230 only
     - ``latency``, ``snr_evm_bound``
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1
   * - stand-in, no ``llr_tlast`` only
     - ``llr_framing``, ``snr_evm_bound``
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1
   * - stand-in, SNR and EVM bound only
     - ``snr_evm_bound``
     - KNOWN for all four, exit 0
     - KNOWN for all four, exit 0
   * - stand-in, TEST line without ``checks=``
     - not named
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1
   * - stand-in, no TEST line
     - not named
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1
   * - copy expecting a latency of 230, P = 8
     - ``latency``, ``snr_evm_bound`` (``monitor_short``
       ``snr_evm_bound`` only)
     - KNOWN for all four, exit 0
     - FAIL for the three DP-16QAM tests, KNOWN for ``monitor_short``,
       exit 1
   * - copy flagging every ``llr_tlast``, P = 8
     - ``llr_framing``, ``snr_evm_bound``
     - KNOWN for all four, exit 0
     - FAIL for all four, exit 1

``monitor_short`` does not check the latency of its bursts, so the copy
that expects 230 cycles leaves it KNOWN. The stand-in also gave
``penalty16`` the BER points of its recorded run, which the judge puts at
1.78 dB, and the runner of 73965af reported it KNOWN with
``checks=penalty``. With one point only the judge could not place BER 1e-3,
and the test failed with ``checks=penalty_judge``.

The target runs named in the known failures were run at P = 64 on
73965af, and ``pdl_long16_high_rot`` also at P = 8. Every one failed on
the checks of its line alone, with the counts of its line. The results are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``acquisition``
     - KNOWN, ``checks=latency``
     - 498 of 500, grant 374 one sample off, one error
   * - ``tracking16``
     - KNOWN, ``checks=hold_lock``
     - 45 of 50 held. The three bursts that lost lock exceed the BER cap
       (0.15 to 0.22), which counts as ``hold_lock``.
   * - ``penalty16``
     - KNOWN, ``checks=penalty``
     - 1.770 dB
   * - ``pdl_long``, ``pdl_long_rot``
     - KNOWN, ``checks=hold_lock``
     - 9 of 10 held each
   * - ``pdl_long_high``, ``pdl_long_cma``
     - PASS
     - 10 of 10 held each
   * - ``pdl_long16``, ``pdl_long16_cma``, ``pdl_long16_high_rot``
     - KNOWN, ``checks=hold_lock``
     - 8, 7 and 9 of 10 held
   * - ``pdl_long16_rot``
     - KNOWN, ``checks=hold_lock``
     - 6 of 10 held. The lost bursts take 16 re-seeds in all (13 on
       one), and three exceed the BER cap. Both count as ``hold_lock``.
   * - ``pdl_long16_high_rot``, P = 8
     - KNOWN, ``checks=hold_lock``
     - 9 of 10 held, the lost burst's BER above the model receiver's
       counts as ``hold_lock``

Note that ``pdl_long16_rot`` took 16 re-seeds on this tree where its line
gives 5 for commit ec3c735. The acquisition run and ``tracking16`` took
4.5 minutes side by side, and the other nine runs 3.6 minutes two at a
time, on an otherwise idle host. The mutant stage, coverage and formal
proofs were not run.

7.13 Delay line, context forwarding, CTX strobes and one-cycle reset
--------------------------------------------------------------------

The mends of the delay line's read data, the forwarding of table writes at
the transfers of a context record, the CTX write strobes and the one-cycle
reset were each run against the RTL of commit a46a5e1 and against the
mended RTL. The results are given in the following table, at seed 1 unless
a seed is named.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL of a46a5e1
     - Mended RTL
   * - A counter streamed through ``osd_burst_seq_delay`` at P = 8 with
       ``OSD_RAM_MACROS`` for 1,200 cycles, with a macro model that reads
       on every enabled cycle (scratch bench, not committed)
     - 465 of 930 valid outputs not 160 cycles late (464 at 162 cycles)
     - 0 of 930
   * - ``make test-macros-p8`` (section 5.1)
     - 1 of 12 passed, 8 failed (SYNC_FAIL, bit errors), 3 KNOWN
     - 9 of 12 passed, the 3 others failing on the SNR and EVM bound only
   * - ``make test-macros-p64``
     - 1 of 12 passed, 11 failed
     - 9 of 12 passed, the same 3 on the bound only
   * - ``ctx_fwd_match``, P = 8 and 64
     - FAIL, a write completing at ``t_detect`` + 10 (P = 8) or + 9
       (P = 64) does not reach the gain or clock phase
     - PASS
   * - ``ctx_fwd_handover``, P = 8 and 64
     - FAIL, a write completing at ``t_detect`` + 152 (P = 8) or + 154
       (P = 64) leaves FREQ_PRIOR clear
     - PASS
   * - ``ctx_fwd_writeback``, P = 8 and 64
     - FAIL at G = 247 (P = 8) and G = 245 (P = 64), neither CLK_FALLBACK
       nor FREQ_PRIOR set
     - PASS
   * - ``ctx_strobe``, P = 8 and 64
     - FAIL, 42 (P = 8) and 44 (P = 64) errors, a write with ``pstrb`` 0
       changes the word
     - PASS, and seeds 2 to 8 at P = 8
   * - ``reset_pulse_beats``, P = 8 and 64
     - FAIL, the old beat on ``llr_tdata`` (256 LLRs at P = 64, 32 at
       P = 8) in the first cycle after the reset, ``a_idle_user`` fires
     - PASS
   * - ``reset_pulse_after``, P = 8 and 64
     - FAIL, ``a_epoch_with_load`` fires at the edge after the reset
     - PASS
   * - ``reset_two_cycles``, P = 8 and 64
     - PASS
     - PASS

The ``ctx`` proof fails on the context RTL of a46a5e1 and both table proofs
fail on a table that ignores the strobes (section 8). On the first merge of
the mends, ``ctx_strobe`` at P = 8 stopped on ``a_ctx_write_sent``, a
checker that expected a write-back of the same entry inside the broadcast
of an APB write half. The table broadcasts the APB bytes over the entry as
read and the waiting write-back with the APB bytes on top one cycle later,
as the interface specification orders it, so the checker was corrected.

A scratch sweep of one-cycle resets at P = 8, at every cycle from 2 to 820
of a two-burst run with three grants queued, a context in flight and CTX
reads and partial writes across the reset, compared 1,638 runs of one-cycle
and two-cycle resets and 814 further one-cycle runs at seeds 2 and 3. No
checker fired, and no valid or strobe line of the ports or of the
sequencer's interfaces differed between the two reset lengths. The front
end's samples differed by a few LSB for up to about 450 cycles, as listed
among the README's known issues.

The mutant rows of the changed lines were re-pointed with the same faults
and run against their tests: M02 (tap bank load, killed by ``smoke``),
M03, M11, M31 and M44 (context forwarding and allocation, register-file
reset, trial start), all killed. ``.ci/run`` of commit c88d0f0 from a clean
clone with an empty HOME took 1,213 s on a host shared with one helper's
P = 8 builds and passed with 17,470 checks passed and 15 failed, all 15
among the known lines. Both default lists passed 68 of 72 tests, with
``monitor_short``, ``qam_clean``, ``qam_mixed`` and ``qam_same_onu``
failing on ``snr_evm_bound`` only. The macro list passed 9 of 12, coverage
was 95.3% of lines and 97.7% of branches with 84 of 88 cover points, the
six formal proofs passed (6, 3, 14, 55, 115 and 5 s), and the mutant table
had 43 rows killed and 7 proved.

7.14 DC removal
---------------

``dc_offset`` and ``dc_step`` were run on the tree of commit b79fac7 with
the ADC offsets of the model and the two tests added. The testbenches were
built with ``make -j4 tb-p8`` and ``make -j4 tb-p64``, and the tests ran
through ``dv/tb/run_tests.sh -s <seed> build/tb_p<P> dc_offset dc_step``.
Seed 1 is the sign-off seed. Seeds 2 to 30 served to set the tolerances and
as robustness runs. The results are given in the following table, with the
cycles counted from time zero and the wall time of one simulation on a
host at a load near 1.

.. list-table::
   :header-rows: 1

   * - Run
     - P
     - Seed
     - Result
     - Cycles
     - Wall time
   * - ``make model-selftest``
     -
     -
     - 61 passed, among them five checks of the ADC offsets
     -
     - 4 s
   * - ``dc_offset``
     - 8
     - 1
     - PASS
     - 33,621
     - 2.8 s
   * - ``dc_step``
     - 8
     - 1
     - PASS
     - 2,588
     - 0.4 s
   * - ``dc_offset``
     - 64
     - 1
     - PASS
     - 33,619
     - 18.8 s
   * - ``dc_step``
     - 64
     - 1
     - PASS
     - 2,584
     - 2.0 s
   * - ``dc_offset`` and ``dc_step``
     - 8
     - 2 to 6
     - PASS
     - 33,618 to 33,624 and 2,584 to 2,594
     - 2.7 to 3.0 s and 0.4 s
   * - ``dv/tb/run_tests.sh -j 3 -s 1 build/tb_p8 dv/tb/tests.txt``
     - 8
     - 1
     - 70 passed, 4 KNOWN (``monitor_short``, ``qam_clean``,
       ``qam_mixed`` and ``qam_same_onu`` on ``snr_evm_bound`` only)
     -
     - 12.7 s for the list

The P = 64 default list was not run. The gain tolerance of 0.1 dB was set
from seeds 2 to 30 of ``dc_step`` (319 bursts, 0.022 dB rms, largest
0.063 dB) and seeds 2 to 12 of ``dc_offset`` (44 bursts, 0.016 dB rms,
largest 0.041 dB) at P = 8. The SNR margin of 1 dB was set from scratch
runs of ``dc_offset`` with zero offsets at P = 64, seeds 1 to 7, where the
RTL's SNR lay between 0.55 dB below and 0.51 dB above the model
receiver's on the same samples. At P = 8 with the offsets (seeds 1 to 6)
it lay within 0.18 dB.

Each test was also run from a scratch copy of its file, which is not
committed, to show that it fails when the offsets reach the receiver and
passes without offsets. The results at seed 1 are given in the following
table. They are the same at P = 8 and P = 64.

.. list-table::
   :header-rows: 1

   * - Scratch change
     - ``dc_offset``
     - ``dc_step``
   * - ``dc_enable`` cleared after set-up, and kept clear in ``dc_step``
     - FAIL on ``status`` and ``counters``. The offsets hold the
       sub-block power above DET_OFF, so after one unmatched start every
       grant is MISSED, and CNT_DETECT reads 1 against 5
     - FAIL on ``status`` and ``counters``. 9 of 11 grants MISSED, the
       two bursts after the zero set received, CNT_DETECT 4 against 17 and
       CNT_UNMATCHED 2 against 6
   * - offsets zero
     - PASS, no unmatched start, the gain within 0.001 dB of the model
       receiver's
     - PASS, no unmatched start

A third scratch copy of ``dc_offset`` added a further offset to every lane
200 cycles before the first window. The loop at ``dc_shift`` 12 removes
5 to 14% of it by the gain windows of the four bursts, so it stands for
the residual of a faulty loop. The runs at P = 8 and seed 1 are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Further offset per lane
     - Result
   * - 0.25 LSB
     - PASS
   * - 0.5 LSB
     - PASS, the SNR 0.26 to 0.63 dB below the model receiver's
   * - 0.75 LSB
     - FAIL on ``dc_gain`` and ``dc_snr``
   * - 1.8% of the lane's offset (0.23 to 0.70 LSB), the residual of a
       loop at half the specified rate after 8 of its specified time
       constants
     - PASS, the SNR 0.59 to 0.88 dB below the model receiver's
   * - 4.1% of the lane's offset (0.52 to 1.55 LSB)
     - FAIL on ``dc_snr``
   * - 7.0% of the lane's offset (0.89 to 2.64 LSB)
     - FAIL on ``status``, ``counters`` and ``dc_snr``. The residual holds
       the idle power above DET_OFF, so the detector does not re-arm after
       the first burst

Two behaviours seen in these runs follow from the specification and are
not faults. At ``dc_shift`` 4 the loop also follows the signal, and with
zero offsets at P = 8 the RTL's SNR lay 0.6 to 1.9 dB below the model
receiver's, which has no DC loop. At P = 64 it lay between 0.36 dB below
and 0.34 dB above, within the spread seen at ``dc_shift`` 12. A step of the
offsets on an idle line places one unmatched start, because the residual
is power to the detector until the loop has followed it. A grant accepted
before that power has fallen below DET_OFF would have the start
remembered against it and be reported EARLY, so the tests accept each
grant no earlier than 80 cycles after a change.

The sign fault of the DC loop's update (mutant M59, ``+`` to ``-`` on the
estimate's update in ``osd_fe_dc``) was applied to a copy of the tree and
both tests were run on it at seed 1. The runs are given in the following
table. ``smoke`` passes on the same copy at both sizes.

.. list-table::
   :header-rows: 1

   * - Run
     - P
     - Result
   * - ``dc_offset``, testbench binary of the copy
     - 8 and 64
     - FAIL on ``status`` and ``counters``, every grant MISSED
   * - ``dc_step``, testbench binary of the copy
     - 8 and 64
     - FAIL on ``status`` and ``counters``, every grant MISSED
   * - ``python3 scripts/osd_mutants.py run --ids M59``
     - 8
     - killed by ``dc_step`` in 26 s

8. Formal proofs
================

``make formal`` runs the SymbiYosys proofs of the burst sequencer, whose
wrappers are described in ``dv/formal/README.rst``. A proof that fails, is
undecided or times out fails the target. One run of ``make formal`` on
the integration tree with the context forwarding and the CTX strobes took
137 s for the six proofs of the default list, one after the other, on a
host at a load of about 4. The proofs are listed in the following table
with the times of that run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Depth
     - Time
   * - ``fill_reduced``
     - Fills leave the queue in push order, each once, the queue never
       overflows while fills do not outnumber the slots, and with the sink
       ready a fill is offered within ``DEPTH`` cycles of its push
     - abc pdr
     - unbounded
     - 5 s
   * - ``fill_slots``
     - As ``fill_reduced``, at the product size of 16 slots, so a fill is
       offered within 16 cycles of its push
     - abc pdr
     - unbounded
     - 506 s, run alone, not in the default list
   * - ``grant_order``
     - Every accepted grant gets exactly one outcome. An invalid grant is
       filled in the next cycle with its slot, and a valid one enters the
       queue and leaves it in acceptance order, as a fill one cycle after its
       pop or as a matched burst in the cycle of its pop. The queue level
       equals the grants accepted and not yet left.
     - abc pdr
     - unbounded
     - 2 s
   * - ``grant_progress``
     - A head grant whose window has closed (arrival offset against the
       window end at least ``CLOSE_AT``) leaves in that cycle, a waiting
       entry becomes the head in the next cycle, and with a free report slot
       the port refuses a grant only while the queue is full
     - smtbmc yices
     - 10 cycles
     - 11 s
   * - ``table_forward``
     - The table's entries agree with a model of the interface rules
       (strobed bytes of an APB word written after a write-back of the same
       cycle) except in the cycle after a write-back that waited in the
       table, an APB read returns its word of that model, and an armed head
       grant holds the broadcast entry of its ONU in every cycle, the
       response cycle of its arming read included. Requests, strobes and
       write-backs are free, and a write-back in an APB write half goes to
       another entry.
     - abc pdr
     - unbounded
     - 37 s
   * - ``table_apb_meet``
     - As ``table_forward``, with every write-back of an APB write half on
       the entry being written
     - smtbmc yices
     - 8 cycles
     - 79 s
   * - ``ctx``
     - A start matched at least 76 cycles after the t0 of the previous
       start and 152 cycles after the one before finds a free context, when
       every Stokes result comes by t0 + 150 and window cycle 0 leaves the
       delay line from t0 + 152 to t0 + 168 (``osd_burst_seq_ctx``, P = 8).
       With free broadcasts of two ONUs and free clock results, a busy
       context holds its ONU's entry in every field not yet consumed, the
       handover register holds the frequency, and the handover takes the
       broadcast of its own cycle, so a write in the allocation, move and
       handover cycles is covered.
     - smtbmc yices, k-induction
     - unbounded, induction depth 4
     - 3 s

Each passing proof was run once by hand on a copy of the RTL with one planted
fault, and each failed there: the fill queue writing its second fill over
the first, the grant queue not popping a matched head, the head closing one
cycle late, and the arming read dropping a write of its response cycle. The
last was found by a bounded run of the table wrapper (smtbmc, depth 9), as
pdr did not finish on it within 300 s. The fill bound also fails when it is
lowered by one cycle. On a copy where a move to the handover register does
not free its context, the ``ctx`` proof ends undecided, which fails the
target. With the timing lowered by the wrapper's parameters (gaps of 12 and
24 cycles, window cycle 0 at 24 to 28), a bounded run of 40 cycles on that
copy finds two busy contexts at the third start, and so does one on the
design with the Stokes limit at 23 instead of 22. The environment therefore
reaches the case that the proof rules out. The extended ``ctx`` proof
fails at step 2 on the context RTL without forwarding at the transfers (a
write in the allocation cycle), and in induction on copies that load the
handover register, or take the handover from it, without the write of that
cycle. Both table proofs fail on a copy of the table that ignores the
strobes. These runs are not part of ``make formal``.

The ``table_apb_meet`` proof first failed with a counterexample of 6
cycles: the table held such a write-back for one cycle and then wrote it
whole, so it won for every field, against section 11 of the interface
specification. The held write-back now takes the APB word's fields when
both name the same entry, and the proof passes.

Together the proofs cover the sequencer's part of the report path. They
start at the accepted grant and end at its outcome: an invalid fill, a fill
of a closed or context-less grant, or a matched burst handed to the contexts
and the event queue. A report of a closed window is offered on the fill port
at the earliest two cycles after the close, and at the latest ``DEPTH`` + 1
cycles after it with the sink ready. At the product size of 16 slots the
bound is 17 cycles, which ``fill_slots`` proves. That proof took 506 s at a
load near 35, so it is left out of the default list and runs by ``make
formal FORMAL_PROOFS=fill_slots FORMAL_TIMEOUT=1200``. Its bound was not
lowered by one cycle as a check, because the bounded run of that check did
not reach 16 cycles within 10 minutes. The matched burst's way through the event queue, the delay line, the handover
and the monitor's fill of its slot is covered in simulation only, by the
slot checks of ``osd_burst_seq_sva`` (a slot is reserved when free, filled
when open and filled once) and the monitor's own checkers.

Each proof property is also a concurrent assertion of ``osd_burst_seq_sva``,
bound in every simulation, as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent assertions
   * - ``fill_reduced``
     - ``a_fill_queue_order``, ``a_fill_queue_count``,
       ``a_fill_queue_room``, ``a_fill_offered_in_time``
   * - ``grant_order``
     - ``a_invalid_fill_at_once``, ``a_head_fill_in_order``,
       ``a_match_in_order``
   * - ``grant_progress``
     - ``a_head_closes``, ``a_head_loads``, ``a_grant_port_free``
   * - ``table_forward``, ``table_apb_meet``
     - ``a_armed_entry_current``, ``a_wb_not_lost``, ``a_ctx_read_current``,
       ``a_ctx_write_sent``, ``a_ctx_write_no_strobe``, ``a_wb_sent``,
       ``a_wb_sent_late``
   * - ``ctx``
     - ``a_context_free_spaced``, with ``a_stokes_in_time`` for the Stokes
       limit that the proof assumes, and ``a_gain_at_consumption``,
       ``a_clock_at_consumption`` and ``a_freq_at_handover`` for the
       forwarding

The context logic has no timing constant on the way to ``busy``, so the
spacing, the Stokes limit and the window cycle 0 of each burst are rules of
the wrapper. The induction holds with invariants that the wrapper asserts
as well: at most three bursts are in flight, every burst but the oldest
owns its busy context, the oldest is in its context or in the handover
register, and a busy context is at most one cycle past the Stokes limit. The
older check ``a_context_free_at_legal_spacing`` asks for the two-gap
spacing alone and stays in the checker.

The following were not proved. The handover taken straight from a
context, without the handover register, is not reached under the ``ctx``
wrapper's rules, because every Stokes result comes before window cycle 0,
so a copy that drops the write on that path still passes. An APB read
meeting a write-back in its acknowledge cycle was not proved. A grant that
never closes because the time base does not reach its window end is
outside the progress proof, which bounds the close and not the window.

9. Mutants
==========

The mutant table, its runner and its proofs are described in
``dv/mutants/README.rst``. The CI stage runs every row and the proofs of
the surviving rows, and in the ``.ci/run`` of commit 3b29770 its 51 rows
ended with 44 killed and 7 proved, none waived or listed. The rows of the
following table survived an earlier tree without a proof or a waiver and
now have catching tests. Each was run alone by ``scripts/osd_mutants.py run
--ids`` at P = 8 and seed 1 on the shared host.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Catching test
     - Verdict
     - Time
   * - M01
     - the run-length count of the detector counts the sub-blocks below the
       threshold, so a start is placed one cycle early at P = 8
     - ``det_place`` ahead of the row's six tests
     - killed, ``det_place`` one cycle early on all six bursts
     - 992 s, whole P = 8 build in the copy
   * - M45
     - ``f5_valid`` of the seed engine stays high after a job
     - ``test-unit-tap-seed``
     - killed
     - 36 s
   * - M47
     - the age of the half-symbol decision stops counting
     - ``test-unit-tap-half-p8``
     - killed
     - 426 s
   * - M51
     - the positive limit of ``sat_tap`` reads -1 LSB
     - ``test-unit-tap-seed``
     - killed
     - 10 s
   * - M53
     - the record of the seed's path offsets at the first health check of
       a handover epoch is never made
     - ``test-unit-tap-reseed-p8``
     - killed, 4 of 4 bursts
     - 120 s
   * - M04
     - the EVM divider's range check lets sums just above n x 2^18 through
       the division
     - ``test-unit-monitor-p8``
     - killed by the check of the quotient q
     - 19 s
   * - M59
     - the DC loop's update subtracts the error, so the estimate runs away
       from the lane mean
     - ``dc_step`` ahead of ``dc_offset``
     - killed, every grant of ``dc_step`` MISSED
     - 26 s

M45 changes the seed buffers only after ``ready``, where the tap update no
longer reads a re-seed buffer, and M47 only where the handover comes later
than the sequencer gives it. Both are killed at the ports of their own
module, and ``dv/mutants/README.rst`` gives the reasons. M53 acts only on a
centred re-seed that finds a stored healthy response but no kept tap set,
which no top-level test reaches. M04 cannot be seen at the monitor's ports
for any legal burst, so its bench reads the quotient that the monitor's EVM
section defines. M18, waived before, is proved by a state cut.
