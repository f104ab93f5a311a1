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
     - slots b = 2 and 3, and every slot of a position without a payload
       symbol, are zero
   * - Range
     - every LLR within +/-15
   * - Latency
     - beat cycle minus the arrival cycle of the symbol's centre sample is 220
       or 221, the same for every symbol of the burst (not checked on
       SYNC_FAIL, whose payload is placed at the detected start)
   * - Bits
     - hard decision (negative LLR is bit 1) against ``osd_model_bit``, a zero
       LLR counted as half an error
   * - Slips
     - a run starts when 16 of the last 32 symbols of one polarization are
       wrong and ends when at most 4 are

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
     - 0.125 symbol against the model's clock phase, skipped with
       CLK_FALLBACK
   * - ``freq``
     - 30 MHz against the model's offset
   * - ``flags``
     - LOCKED set
   * - ``evm`` (``smoke`` only)
     - at most 0.25 of the symbol amplitude
   * - ``snr`` (``smoke`` only)
     - within 0.5 dB of the value that the EVM gives

2.3 Ports
---------

In every cycle in which ``rst`` is high, ``grant_tready``, ``pready``,
``llr_tvalid`` and ``rpt_tvalid`` must be low, the first cycle of a reset
included. A report beat that
was offered must stay unchanged until it is accepted. A grant must never be
accepted while 16 reports are reserved and not yet delivered. ``time_base``
must advance by one in every cycle outside reset and read 0 or 1 in the first
cycle after it.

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
     - one grant per invalid code (LATE twice), around two valid grants
     - INVALID with the code, the valid grants OK, an invalid grant takes no
       part in the overlap check
     -
   * - ``sync_fail``
     - ``sync_min`` at its maximum, then restored
     - SYNC_FAIL with all LLRs zero, then OK
     -
   * - ``low_conf``
     - line and point preambles
     - LOW_CONF flag, status LOW_CONFIDENCE (SYNC_FAIL allowed by priority)
     - status, flags, BER and latency of each preamble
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
     - OK, gain within 1 dB, BER at most 1e-4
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
     - 6 bursts of 4095 cycles at 32-cycle guards, Es/N0 8 dB, polarization
       rotating at 1 Mrad/s on the Poincare sphere about a random axis, DGD
       up to half a symbol, random ONU, power within +/-7.5 dB
     - every burst OK with LOCKED, no slip run, no reported slip, BER at
       most 3e-2
     - bursts that held lock, BER per burst (``+rotation=`` in rad/s and
       ``+dgd_max=`` in symbols give a control run)

Every test keeps the reset values of the detector thresholds (``DET_ON``
and ``DET_OFF``). ``acquisition``, ``penalty`` and ``tracking`` run outside the
default list. The rotation rate of ``tracking`` is scaled by P / 64 at
P = 8, like the offsets.

4. Readings of the specification
================================

Where the specification leaves room, the tests take the readings below.

.. list-table::
   :header-rows: 1

   * - Topic
     - Reading
   * - Centre sample
     - the sample at or before the true centre, so every lane of a symbol
       stream has the same latency. A centre within the clock-phase
       tolerance (0.125 symbol) of a cycle edge may be judged on either side
       of it, because the receiver's own estimate may fall there.
   * - Lock with low confidence
     - LOCKED may be set on a LOW_CONFIDENCE burst, because lock follows the
       normal decision-directed criteria and the LOW_CONF flag already makes
       it visible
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

5. Running
==========

``make test`` builds both sizes side by side into ``build/tb_p64`` and
``build/tb_p8`` and then runs the list in ``dv/tb/tests.txt`` on both at
once, each with half of ``TB_JOBS`` (the core count by default). ``make
test-acq``, ``make test-penalty`` and ``make test-tracking`` run the long
target tests at P = 64. ``dv/tb/run_tests.sh`` runs a list on one build,
prints each result and the figures, and ends with ``N passed, M failed``. A
failure whose test is named in ``dv/tests/known_failures.txt`` is reported as
known and does not make the script exit non-zero. The seed is set with
``TB_SEED`` and applies to the model, the testbench and Verilator's random
initial state. The logs are written to ``logs/`` in the build folder, and
each holds a REPORT line per report, a MODEL line with the model's true
values for each burst, and LLR lines at the first and last beat of each
burst.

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
   * - every invalid code 1 to 5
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

7. Results
==========

The results below were measured at seed 1 on the design of commit a82c6cb,
and again on a8f17b2 with the same outcome in every test. The default list
was run by ``make -k -j 4 lint test elab`` and by ``make test-top``, and the
target tests by ``make test-acq``, ``make test-penalty`` and ``make
test-tracking``.
The results of the default list are given in the following table. A test
that is not listed passed at both sizes.

.. list-table::
   :header-rows: 1

   * - Test
     - P = 64
     - P = 8
   * - ``sync_fail``
     - FAIL, OK with LOCKED and nonzero LLRs at ``sync_min`` 0xFFFF
     - FAIL, as at P = 64
   * - ``gain``
     - FAIL, the -12 dB burst after the +8 dB burst ends in SYNC_FAIL
     - PASS, gain error within 0.16 dB
   * - ``low_conf``
     - PASS
     - FAIL, the line preamble's payload has latencies 219 and 220, BER
       0.48 with LOCKED set (0.24 without lock at P = 64)
   * - ``min_spacing``
     - PASS
     - FAIL, LOW_CONFIDENCE on a normal burst at 20 dB
   * - ``reset_mid``
     - PASS
     - FAIL, LOW_CONFIDENCE on both bursts after the reset
   * - ``reseed``
     - PASS, one re-seed with SWAP, no bit error
     - PASS, as at P = 64
   * - all others (12)
     - PASS
     - PASS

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
       predicts 406 and agrees on 487. Below 0.2 symbol of DGD 198 of 200
       bursts lock, above 0.45 symbol 11 of 44. The frequency error is
       507 MHz rms and the gain error 0.10 dB rms.
   * - ``penalty``
     - FAIL
     - BER 4.9e-3, 2.1e-3, 6.1e-4 and 1.6e-4 at 9, 10, 11 and 12 dB, a
       penalty of 0.80 dB at 1e-3
   * - ``tracking``
     - FAIL
     - 4 of 6 bursts held lock with BER 8.3e-3 to 9.7e-3. The two bursts
       with DGD of 0.46 and 0.49 symbol reported 3 and 5 slips, and they
       also slip without rotation (``+rotation=0``).

``make -k -j 4 lint test elab``, the command of the continuous
integration, took 352 s and 380 s of wall time in two runs on a shared
machine of 8 cores. The build of the P = 64 testbench took 256 s to 286 s of
that, and the default list about 10 s at each size. On the design of commit b3d3d96 the P = 64 build
took 209 s with ``TB_OPT=-O0`` and no function split and 279 s at the
settings above, a difference within the spread of the shared machine, while
``penalty`` ran in 68 s instead of 9.5 s and ``min_spacing`` in 13.7 s
instead of 3.1 s.
