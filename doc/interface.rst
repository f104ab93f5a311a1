=========================================
Ostuni-DSP Burst Coherent Receiver
=========================================

------------------------------------
Interface and Register Specification
------------------------------------

1. Overview
===========

Ostuni-DSP receives DP-QPSK and DP-16QAM upstream bursts at 25.6 GBaud from
up to 256 ONUs, with P = 64 symbols per polarization per 400 MHz cycle. It acquires
gain, clock phase, polarization and carrier frequency from each burst's
2,048-symbol preamble and delivers 5-bit LLRs to an external FEC decoder,
together with one report per grant. The layout build has P = 8 and the same
cycle timeline. Both formats share the preamble and the pilots, so every
burst is acquired in the same way, and the format of a grant applies to its
payload data symbols only.

All ports are synchronous to ``clk``. The module is ``osd_top`` with the
parameter ``P``.

2. Clock and reset
==================

The block has one clock domain. ``rst`` is synchronous and active high. While
``rst`` is high every port is idle: ``grant_tready``, ``pready``,
``llr_tvalid`` and ``rpt_tvalid`` are low, whatever state the flip-flops
came up in. The LLR data lines (``llr_tdata``, ``llr_tuser`` and
``llr_tlast``) are undefined while ``rst`` is high and zero in every later
cycle in which ``llr_tvalid`` is low. The first cycle after ``rst`` is
sampled low is a normal cycle in which every port accepts transfers.

Reset clears the grant queue, both acquisition contexts, the handover
register, every pending report and every loop state, and it resets all
registers to the values in section 10. The time base restarts at zero. RAM
contents are not cleared. Every ONU context entry reads as zero (not valid)
until it is written after reset, and nothing reads a RAM word that was not
written since reset. Bursts in flight are dropped without reports, because
their grants are gone.

3. Ports
========

The ports of ``osd_top`` are listed in the following table. ``NS`` is 2P.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 8 NS
     - ADC lanes, NS signed samples each
   * - ``time_base``
     - out
     - 32
     - free-running cycle counter
   * - ``grant_tvalid``
     - in
     - 1
     - grant stream valid
   * - ``grant_tready``
     - out
     - 1
     - grant stream ready
   * - ``grant_tdata``
     - in
     - 96
     - grant descriptor (6.1)
   * - ``llr_tvalid``
     - out
     - 1
     - LLR beat valid, no backpressure
   * - ``llr_tdata``
     - out
     - 20 NS
     - 4 NS LLRs of 5 bits (8.1)
   * - ``llr_tuser``
     - out
     - 2P + 18
     - masks, tag, ONU, format, first beat (8.2)
   * - ``llr_tlast``
     - out
     - 1
     - last beat of a burst
   * - ``rpt_tvalid``
     - out
     - 1
     - report beat valid
   * - ``rpt_tready``
     - in
     - 1
     - report beat ready
   * - ``rpt_tdata``
     - out
     - 64
     - report beat (9)
   * - ``rpt_tlast``
     - out
     - 1
     - last beat of a report
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready, wait states on RAM accesses
   * - ``pslverr``
     - out
     - 1
     - APB4 error, unmapped address

4. ADC lanes and time base
==========================

Each ADC lane carries NS = 2P signed 8-bit samples per cycle at two samples
per symbol, sample k in bits ``[8k+7:8k]``, the oldest sample in the lowest
bits. The four lanes are sampled together. There is no valid signal, and
samples are taken in every cycle.

``time_base`` counts cycles from zero after reset and wraps at 2^32. A
sample is said to arrive at time t when it is on the ADC ports in the cycle
in which ``time_base`` equals t. Symbol time is ``t * P + k / 2`` for sample
k of that cycle. Grant windows and the reported detection time refer to this
arrival time.

The ONU transmit clocks are locked to the OLT clock, as in every PON, so the
symbol rate of a burst equals P symbols per cycle and only its phase is
unknown.

The carrier offset of a burst must lie within +/-0.078 turn per symbol
(+/-2 GHz at P = 64). Beyond it the outcome is undefined, and a burst can be
reported OK and LOCKED with wrong data.

5. Burst format
===============

5.1 Symbols and pulse
---------------------

A burst is L cycles long (L P symbols per polarization). The first 32 cycles
(32 P symbols) are the preamble, and the rest is payload. QPSK symbol bits
(b0, b1) map to ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)`` on both
polarizations. DP-16QAM payload data symbols carry four bits (b0, b1, b2,
b3) each and map to

``((1 - 2 b0) (1 + 2 b2) + j (1 - 2 b1) (1 + 2 b3)) / sqrt(10)``

so b0 and b1 are the sign bits, as in QPSK, and b2 and b3 select the outer
level (3 / sqrt(10)) of the in-phase and quadrature parts. Each part is
therefore Gray coded (levels -3, -1, +1, +3 carry b0 b2 = 11, 10, 00, 01).
Both formats have unit mean symbol energy, and the preamble and pilots are
QPSK in every burst. The transmitter uses root-raised-cosine pulses with roll-off
0.5. The receiver does not assume the pulse or the fibre: the
pre-compensation taps (10.5) are programmed with the matched filter
convolved with the link's nominal dispersion compensation.

5.2 Sequences
-------------

Preamble and pilot symbols come from four Fibonacci LFSRs of the polynomial
x^15 + x^14 + 1. In each step the new bit ``s[14] ^ s[13]`` is shifted in at
``s[0]`` and is the output bit. The output bits are taken in pairs (b0 first),
one pair per symbol. Each burst restarts every sequence from its seed.

The sequences are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Seed
     - Use
   * - PRE_X
     - 15'h7B3D
     - preamble symbols 0 to 32 P - 1 of polarization X
   * - PRE_Y
     - 15'h1C6A
     - preamble symbols of polarization Y
   * - PIL_X
     - 15'h5E21
     - pilot m of polarization X
   * - PIL_Y
     - 15'h33F4
     - pilot m of polarization Y

5.3 Pilots
----------

Payload symbol n of each polarization (n counted from zero at the first
payload symbol) is pilot m = n / 64 when n mod 64 = 0. Pilots are part of the
payload. They are delivered as LLRs like data symbols and marked in the
pilot mask.

5.4 Spacing
-----------

Bursts are separated by guards of at least 32 cycles, and a burst can start
at any sample. The preamble fills the Stokes lens on both polarizations,
because X and Y use independent sequences.

6. Grant port
=============

6.1 Descriptor
--------------

The grant port is an AXI4-Stream input with TREADY, one 96-bit descriptor per
beat. The fields are given in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``onu``
     - ONU ID
   * - 15:8
     - ``tag``
     - burst tag, returned with the LLRs and the report
   * - 47:16
     - ``win_start``
     - arrival window start, time base cycles
   * - 63:48
     - ``win_width``
     - window width in cycles, at least 1
   * - 75:64
     - ``length``
     - burst length in cycles, preamble included, 48 to 4095
   * - 76
     - ``fmt``
     - 0 DP-QPSK, 1 DP-16QAM
   * - 95:77
     - reserved
     - ignored

``grant_tready`` is low when every one of the 16 report slots is reserved or
the grant queue (16 entries) is full. A grant is accepted in a cycle where
both ``grant_tvalid`` and ``grant_tready`` are high, and its report slot is
reserved in that cycle. Reports leave in acceptance order.

6.2 Validity
------------

A grant is checked when it is accepted, in the order of the table. The first
rule that fails gives its invalid code, the grant is reported INVALID at
once, it yields no LLRs, and it takes no part in matching or in the overlap
check of later grants.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The grant is invalid when
   * - 1
     - LENGTH
     - ``length`` is below 48
   * - 2
     - FORMAT
     - not used (both values of ``fmt`` are accepted)
   * - 3
     - WINDOW
     - ``win_width`` is zero
   * - 4
     - LATE
     - ``win_start - time_base``, taken as a signed 32-bit number in the
       acceptance cycle, is below 16
   * - 5
     - OVERLAP
     - the window, widened by 16 symbols at its start, begins before the
       latest possible end of the previous valid grant's burst widened by 16
       symbols, that is ``win_start * P - 16 < (prev.win_start +
       prev.win_width + prev.length) * P + 16`` in symbols, computed modulo
       2^32 cycles as a signed difference

7. Burst detection and status
=============================

7.1 Placement
-------------

The detector compares the power of each 8-symbol sub-block with
``DET_ON``. A start is placed at the first of ``det_count`` consecutive
sub-blocks above ``DET_ON`` while no burst is active. At the acquisition
conditions of section 12 the placed start is within 16 symbols of the true
first preamble symbol. A write to DET_ON, DET_OFF or DET_CFG acts from the
next cycle, also on a burst that is held or waiting for its loss.

7.2 Matching
------------

Windows are judged in symbol time with 16 symbols of tolerance at both
edges. A grant with window start W and width D accepts placed starts in
``[W P - 16, (W + D) P + 16)``. The head grant is the oldest valid grant
whose window has not closed, where a window closes once no start placed
later can fall inside it.

A placed start is handled as follows:

* It lies inside the head grant's window: the grant is matched, a context is
  allocated, and the burst is received (7.3).
* It lies before the head grant's window: no grant is consumed. The start is
  remembered against the head grant and the burst is not received.
* No grant is pending: the start is counted as unmatched and ignored.

When a grant's window closes without a matched start, the grant is reported
EARLY if a start was remembered against it, and MISSED otherwise. In either
case it yields no LLRs. A start is never matched to a later grant than the
head, so one early or late burst costs only its own grant.

Matching continues while a burst is received: a start placed while the
detector is in a burst is not possible, because a new start needs the power
to drop first (7.4).

7.3 Received bursts
-------------------

A received burst yields exactly (L - 32) P payload symbols per polarization
on the LLR stream, in order, pilots included, and one report. Its status is
the first that applies of SYNC_FAIL, TRUNCATED, COLLISION, LOW_CONFIDENCE
and OK, and the report's flags give every condition that applied.

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
     - LLRs
   * - SYNC_FAIL
     - frame sync finds no placement it can trust: the best preamble
       correlation is below ``sync_min`` times the correlation energy, or
       less than twice the best correlation two or more symbols away, as
       for a line or point preamble
     - delivered as zeros, payload placed at the detected start
   * - TRUNCATED
     - power lost (``loss_count`` sub-blocks below ``DET_OFF``) more than
       24 symbols before the granted end
     - zero from the first symbol of the cycle in which the loss is placed
   * - COLLISION
     - a sub-block exceeds the burst's measured power by the factor
       ``2^step_shift`` while the burst is active
     - delivered normally
   * - LOW_CONFIDENCE
     - the preamble's Stokes cloud is a line or a point; the equalizer
       starts from the identity seed
     - delivered normally

A line or point preamble normally also fails frame sync, so it is reported
SYNC_FAIL with the LOW_CONF flag and never locks silently.

7.4 Burst end
-------------

The detector holds a matched burst for its granted L cycles from the placed
start. After that it re-arms once ``loss_count`` sub-blocks are below
``DET_OFF``. A burst that runs on past its grant therefore hides the next
start, and the next grant is reported MISSED.

7.5 Contexts
------------

Two acquisition contexts are in flight. A context is taken when a start is
matched and freed when its Stokes result is delivered, at most 150 cycles
after the start is placed. A start matched while both contexts are busy is
reported COLLISION with no LLRs, and its grant is consumed. At legal spacing
(section 5.4) this never happens.

8. LLR stream
=============

8.1 Data
--------

A beat carries the P symbol positions of one main-path cycle on both
polarizations. ``llr_tdata`` holds 4 NS LLRs of 5 bits. Slot ``4 s + b``, in
bits ``[5 (4 s + b) + 4 : 5 (4 s + b)]``, is bit b of symbol position s,
where s = 0 to P - 1 are the X lanes and s = P to 2P - 1 the Y lanes. Bit b
is the bit b of the symbol mapping (5.1). For DP-QPSK, b = 0 is the in-phase
bit and b = 1 the quadrature bit, and slots b = 2 and 3 are zero. A
DP-16QAM burst uses all four slots on its data symbols, and its pilots carry
QPSK LLRs in slots 0 and 1 with slots 2 and 3 zero. An LLR is positive when
the bit is more likely 0, and its LSB is 1 nat. With unit symbol energy,
noise power ``sigma^2`` per complex symbol and y = Re(z) (Im(z) for b = 1
and 3) the max-log LLRs are listed in the following table, with
a = 1 / sqrt(10). Each is rounded and saturated to +/-15, as the Receiver
Microarchitecture Specification (section 7.9) gives in fixed point.

.. list-table::
   :header-rows: 1

   * - Format
     - Bit
     - LLR
   * - DP-QPSK
     - b = 0, 1
     - ``2 sqrt(2) y / sigma^2``
   * - DP-16QAM
     - b = 0, 1
     - ``4 a y / sigma^2`` when abs(y) <= 2 a, else
       ``8 a (y - a sign(y)) / sigma^2``
   * - DP-16QAM
     - b = 2, 3
     - ``4 a (2 a - abs(y)) / sigma^2``

Slots of positions that are not payload symbols are zero.

8.2 Sideband
------------

The fields of ``llr_tuser`` are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - P - 1 : 0
     - ``sym_valid``
     - position s (and s + P) holds a payload symbol
   * - 2P - 1 : P
     - ``pilot``
     - position holds a pilot
   * - 2P + 7 : 2P
     - ``tag``
     - grant tag
   * - 2P + 15 : 2P + 8
     - ``onu``
     - ONU ID
   * - 2P + 16
     - ``fmt``
     - format
   * - 2P + 17
     - ``first``
     - beat holds payload symbol 0

Beats of one burst are consecutive. The first beat has ``first`` set and the
last has ``llr_tlast`` set, and a burst whose payload fits one beat has
both. Symbols are not realigned, so the first and last beats are partial.
Bursts are never interleaved, and there is no backpressure.

8.3 Latency
-----------

The receiver places symbol n of a burst at the input sample position
2 n + o, counted from the placed start, where the offset o lies in [0, 2)
samples. It is twice the clock phase of the report (``clk_phase``), which
already contains the half-symbol choice. A symbol whose position o falls in
the ADC cycle t leaves in the beat of cycle t + 224. The figure is the same
for every symbol of every burst. For a burst whose polarizations are placed
one symbol apart (8.4), the position is that of the later polarization.

The position includes the group-delay step of section 11 when the burst
used a stored offset, and the latency is counted from that position.
Otherwise it differs from the true symbol centre by the clock-phase error
only. Slow tracking moves the interpolation point by up to half a sample
inside a burst but never the symbol-to-lane mapping, so it does not change
the latency.

8.4 Polarization placement
--------------------------

A DGD near half a symbol with the principal states on the transmitted
polarizations can leave the equalizer's X and Y outputs one symbol apart.
Frame sync therefore places each polarization on its own, within one symbol
of the other, and carrier recovery delays the earlier polarization by one
symbol. Slot 4 s + b of a beat then holds symbol n of both polarizations, as
for any other burst. The report's ``pol_skew`` field (9) says which
polarization was delayed, and the latency of 8.3 refers to the other one.

9. Report stream
================

Each grant yields one report of four 64-bit beats on ``rpt_t*``, beat 0
first, with ``rpt_tlast`` on beat 3. Reports leave in grant acceptance order
and wait for ``rpt_tready``. No report is ever dropped, because its slot was
reserved when the grant was accepted. The fields are listed in the following
table.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
     - Description
   * - 0
     - 7:0
     - ``tag``
     - grant tag
   * - 0
     - 15:8
     - ``onu``
     - ONU ID
   * - 0
     - 19:16
     - ``status``
     - status code, table below
   * - 0
     - 20
     - ``fmt``
     - format
   * - 0
     - 23:21
     - ``invalid``
     - invalid code (6.2), zero otherwise
   * - 0
     - 31:24
     - ``flags``
     - condition flags, table below
   * - 0
     - 39:32
     - ``reseeds``
     - equalizer re-seeds, saturating
   * - 0
     - 55:40
     - ``slips``
     - corrected cycle slips, saturating
   * - 0
     - 57:56
     - ``pol_skew``
     - 0 polarizations not skewed, 1 X delayed by one symbol, 2 Y delayed by
       one symbol (8.4)
   * - 0
     - 63:58
     - reserved
     - zero
   * - 1
     - 31:0
     - ``t_detect``
     - arrival time of the cycle holding the placed start
   * - 1
     - 47:32
     - ``llr_beats``
     - LLR beats delivered
   * - 1
     - 63:48
     - ``conf_ratio``
     - Stokes eigenvalue ratio, smallest over middle, U0.16
   * - 2
     - 19:0
     - ``freq``
     - carrier frequency at burst end, turns per symbol, LSB 2^-22
   * - 2
     - 35:20
     - ``gain``
     - burst gain, U5.11
   * - 2
     - 51:36
     - ``clk_phase``
     - clock phase used, turns of a symbol period
   * - 2
     - 63:52
     - ``freq_acq``
     - acquisition frequency, turns per symbol, signed, LSB 2^-14 (9.2)
   * - 3
     - 15:0
     - ``evm``
     - RMS EVM over the payload, U0.16 of the symbol amplitude
   * - 3
     - 31:16
     - ``snr``
     - SNR from the EVM, dB, signed Q8.8
   * - 3
     - 47:32
     - ``pdl``
     - PDL from the Stokes cloud, dB, signed Q8.8
   * - 3
     - 63:48
     - ``dgd``
     - DGD from the equalizer taps, symbols, U4.12 (9.3)

Fields that do not apply to a report without data (EARLY, MISSED, INVALID,
COLLISION without context) are zero, except ``tag``, ``onu``, ``fmt``,
``status`` and ``invalid``.

The status codes are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - LLRs
   * - 0
     - OK
     - yes
   * - 1
     - EARLY
     - no
   * - 2
     - MISSED
     - no
   * - 3
     - TRUNCATED
     - yes, zero after the loss
   * - 4
     - COLLISION
     - yes, or none when no context was free
   * - 5
     - INVALID
     - no
   * - 6
     - SYNC_FAIL
     - yes, all zero
   * - 7
     - LOW_CONFIDENCE
     - yes

The flag bits are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - LOCKED
     - decision-directed lock held at the end of the payload
   * - 1
     - LOW_CONF
     - the preamble's Stokes cloud was degenerate
   * - 2
     - CLK_FALLBACK
     - the clock line was weak and the context phase was used
   * - 3
     - TRUNC
     - power was lost before the granted end
   * - 4
     - COLLISION
     - a power step was seen in the burst, or no context was free
   * - 5
     - SYNC_FAIL
     - frame sync failed
   * - 6
     - SWAP
     - the equalizer outputs were exchanged to restore X and Y
   * - 7
     - FREQ_PRIOR
     - the context frequency was used as the NCO's starting point

9.1 Measurement points
----------------------

The monitor fills the report of every received burst (every status except
EARLY, MISSED, INVALID and COLLISION without context) after the burst's last
window cycle has passed carrier recovery. Its fields are measured at the
points listed in the following table. W = L + 1 + ceil(34 / P) is the length
of the burst's main-path window for a grant of L cycles (the Microarchitecture
Specification, section 3).

.. list-table::
   :header-rows: 1

   * - Field
     - Measured on
     - When
   * - ``evm``, ``snr``
     - carrier-recovery output, payload positions s = g P / 8 (g = 0 to 7)
       of both polarizations whose LLRs are not zeroed
     - every payload cycle of the window
   * - ``slips``, ``reseeds``
     - corrected cycle slips and equalizer re-seeds
     - from the end of the previous window to the end of this one
   * - ``freq_acq``
     - NCO frequency when the preamble estimate is applied
     - once, at window cycle ``T_NCO_VALID`` of the equalizer output
   * - ``freq``
     - NCO frequency, including slow tracking
     - when the NCO works on the window's last cycles
   * - ``pdl``, ``conf_ratio``
     - Stokes cloud of the preamble
     - at acquisition
   * - ``dgd``
     - equalizer taps (9.3)
     - tap set on the tap bus when window cycle W - 2 enters the equalizer

EVM is ``sqrt(sum |z - d|^2 / n)`` over the n measured symbols z with their
decisions d, and
``snr = -20 log10(evm)``. A burst with no measured symbol has ``evm`` 0xFFFF
and ``snr`` 0. Note that every zeroed LLR position (after a loss, and the whole
burst on SYNC_FAIL) is left out. The decision d is the nearest DP-QPSK point
(+/-1/sqrt(2) per dimension) for DP-QPSK bursts and for the pilots of every
burst, and the nearest DP-16QAM point (+/-1/sqrt(10) or +/-3/sqrt(10) per
dimension) for the data symbols of DP-16QAM bursts. Both constellations
have unit mean energy, so the EVM of both formats is relative to the mean
symbol energy.

9.2 Frequency fields
--------------------

``freq_acq`` is the NCO frequency applied by the burst's acquisition, which
is the preamble estimate (or the context frequency if no estimate was
applied), shifted right by 8 bits with sign (rounded towards minus
infinity). Its LSB is 2^-14 turns per symbol and its range is +/-1/8 turn per
symbol. ``freq`` is the full 20-bit NCO frequency near the burst end. Both are
offsets in turns per symbol, so a value v of ``freq`` is v x 2^-22 x
400 MHz x P in hertz. The 20-bit acquisition value is in the register
MON_FREQ_ACQ (10.4).

9.3 DGD
-------

The DGD is taken once per burst from the equalizer taps in use when the
burst's window cycle W - 2 enters the equalizer. At legal spacing that tap
set is at least 6 cycles older than the next burst's trial seed (the
Microarchitecture Specification, section 4.1), so it always belongs to the
burst. With h_f[k] the tap k (k = 0 to 8) of filter f, the responses at
-1/4 and +1/4 of the symbol rate are the 2x2 matrices

* A = [[A_xx, A_xy], [A_yx, A_yy]] with A_f = sum over k of
  h_f[k] exp(+j pi (k - 4) / 4),
* B = [[B_xx, B_xy], [B_yx, B_yy]] with B_f = sum over k of
  h_f[k] exp(-j pi (k - 4) / 4).

Both frequencies lie in the flat part of the spectrum, where the equalizer is
well trained.

With t = trace(adj(A) B) and d = det(A) det(B), the angle

``alpha = atan2(sqrt(max(0, 4 |d| - |t|^2)), |t|)``

lies in [0, pi/2], and ``dgd`` = round(4096 x 2 alpha / pi) symbols in U4.12,
from 0 to 4096 (one symbol). For a channel of first-order DGD tau the
eigenvalues of A^-1 B are c exp(+/-j pi tau / 2), so 2 alpha / pi is tau.
A DGD above one symbol aliases. A tap set with t = 0 and d = 0 gives 0. The
unit computes the formula in fixed point, and the bounds of 9.4 include its
rounding.

9.4 Estimate bounds
-------------------

The monitor's estimates are within the bounds of the following table of the
channel model's true values (the Reference Model Specification, section 2).
A bound applies to bursts reported OK with LOCKED set, in channels with
uniform random polarization, DGD up to half a symbol, PDL up to 3 dB,
+/-2 GHz offset, 500 kHz combined linewidth, a 15 dB power spread and Es/N0
from 7 dB to 20 dB for DP-QPSK and from 14 dB to 22 dB for DP-16QAM. At
least 95% of such bursts of a run (rounded down) must be within every
bound. PDL_t, DGD_t, f_t and Es/N0 are the model's values, and
r = 10^(-PDL_t / 20).

.. list-table::
   :header-rows: 1

   * - Estimate
     - Bound at P = 64
     - Bound at P = 8
     - Main error source
   * - ``dgd``
     - abs(dgd - DGD_t) <= 0.10 symbol
     - abs(dgd - DGD_t) <= 0.15 symbol
     - tap misadjustment and the 9-tap truncation of the fractional delay
   * - ``pdl``
     - abs(pdl - PDL_t) <= 0.2 PDL_t + 0.5 dB
     - abs(pdl - PDL_t) <= 0.2 PDL_t + 1.0 dB
     - ASE in the mean s0 (offset scaled by 0.83 at 7 dB), cloud size
   * - ``freq_acq``
     - abs(f - f_t) <= 1.6e-3 turn per symbol
     - abs(f - f_t) <= 8.0e-3 turn per symbol
     - fourth-power estimate over 8 cycles, DGD crosstalk
   * - ``freq``
     - abs(f - f_t) <= 1.6e-3 turn per symbol
     - abs(f - f_t) <= 8.0e-3 turn per symbol
     - loop noise and phase-noise wander
   * - ``snr``
     - Es/N0 - 1.5 dB - 10 log10((1 + r^2)^2 / (4 r^2)) <= snr <= Es/N0 + 0.5 dB
     - same
     - implementation penalty, PDL noise enhancement, decision errors
   * - ``evm``
     - the ``snr`` bound applied to -20 log10(evm / 65536)
     - same
     - as ``snr``

At 25.6 GBaud, 1.6e-3 turn per symbol is 41 MHz. The running values of
MON_EVM and MON_SNR (10.4) meet the same bounds in a run of constant Es/N0
and PDL.

10. Registers
=============

10.1 Access
-----------

Registers are 32 bits wide at word-aligned byte addresses. Writes honour
``pstrb``, the ONU context words included: only the strobed bytes change,
and a write with ``pstrb`` zero changes nothing. Register accesses complete
without wait states, except CAP_DATA reads (10.5), and ONU context accesses
insert wait states until the table is reached. An address that is not
word-aligned is outside the map. An access to an address outside the map
completes with ``pslverr`` high, a read returning zero and a write changing
nothing. Read-only registers ignore writes without an error.

10.2 Map
--------

The register map is given in the following table. Reset values are in
hexadecimal. The reset value of STK_CFG depends on the build, because the
Stokes window holds 30 P vectors and the smaller window of the layout build
needs its own confidence limits. Builds with P below 64 take the P = 8 value.
Bits outside the listed fields are reserved. Software writes them as zero,
and their read value is undefined.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 05D00001
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 000003DF
     - 0 rx_enable, 1 dc_enable, 2 iq_enable, 3 clk_track_enable,
       4 freq_track_enable, 5 freq_prior_enable, 6 dd_enable,
       7 reseed_enable, 8 payload_stokes_enable, 9 trial_enable,
       10 offset_seed_enable
   * - 0x008
     - STATUS
     - RO
     - 0
     - 4:0 grant_level (valid grants queued), 9:8 ctx_busy (acquisition
       contexts in use, one bit each), 10 burst_live (a received burst on
       the live bus), 20:16 report_level (report slots reserved and not yet
       freed)
   * - 0x00C
     - FE_CFG
     - RW
     - 000000CC
     - 3:0 dc_shift, 7:4 iq_shift
   * - 0x010
     - DESKEW_X
     - RW
     - 0
     - 15:0 XI delay, 31:16 XQ delay, signed samples Q0.15
   * - 0x014
     - DESKEW_Y
     - RW
     - 0
     - 15:0 YI delay, 31:16 YQ delay
   * - 0x018
     - AGC_TARGET
     - RW
     - 00000200
     - 15:0 target RMS per polarization after gain, gained-sample LSB
   * - 0x01C
     - DET_ON
     - RW
     - 00002000
     - 23:0 sub-block power that starts a burst
   * - 0x020
     - DET_OFF
     - RW
     - 00001000
     - 23:0 sub-block power below which power is lost
   * - 0x024
     - DET_CFG
     - RW
     - 00021002
     - 3:0 det_count, 15:8 loss_count, 19:16 step_shift
   * - 0x028
     - TIM_CFG
     - RW
     - 00080400
     - 15:0 clk_line_min, 19:16 clk_track_shift
   * - 0x02C
     - STK_CFG
     - RW
     - 6000C800 (P = 64), 6800999A (P = 8)
     - 15:0 conf_min, least middle over largest eigenvalue, U0.16;
       31:16 conf_power_min, least largest eigenvalue over mean s0 squared,
       U0.16
   * - 0x030
     - FRQ_CFG
     - RW
     - 00000005
     - 3:0 freq_track_shift
   * - 0x034
     - TAP_CFG
     - RW
     - 00008697
     - 3:0 cma_shift, 7:4 dd_shift, 11:8 cma_fast_shift,
       15:12 cma_fast_cycles
   * - 0x038
     - TAP_LIMITS
     - RW
     - C0001000
     - 15:0 singular_min, 31:16 diverge_max
   * - 0x03C
     - CAR_CFG
     - RW
     - 04084000
     - 15:0 sync_min, 19:16 vv_half, 23:20 freq_fb_shift, 26:24 slip_pilots
   * - 0x040
     - LLR_CFG
     - RW
     - 0
     - 15:0 llr_scale_man, U8.8, zero for the burst's own scale
   * - 0x044 + 4 k
     - PRECOMP k (k = 0 to 8)
     - RW
     - 2000 for k = 4, else 0
     - 15:0 real, 31:16 imaginary, signed, 1.0 = 8192
   * - 0x068
     - QAM_CFG
     - RW
     - 000F0899
     - 3:0 rde_shift, 7:4 dd16_shift, 15:8 rde_cycles, 19:16 bps_half
   * - 0x06C
     - DISP_CFG
     - RW
     - 0
     - 15:0 gd_coef, group delay of the pre-compensation per unit
       frequency offset, signed Q3.12 symbols per turn per symbol; 31:16
       reserved
   * - 0x080
     - CNT_GRANT
     - RO
     - 0
     - grants accepted
   * - 0x084 + 4 c
     - CNT_STATUS c (c = 0 to 7)
     - RO
     - 0
     - reports sent with status code c
   * - 0x0A4
     - CNT_DETECT
     - RO
     - 0
     - starts placed
   * - 0x0A8
     - CNT_UNMATCHED
     - RO
     - 0
     - starts that matched no grant
   * - 0x0B0
     - MON_BURST
     - RO
     - 0
     - last measured burst: 7:0 tag, 15:8 ONU, 19:16 status, 20 fmt,
       24 LOCKED, 31 valid
   * - 0x0B4
     - MON_DGD
     - RO
     - 0
     - 15:0 ``dgd`` of the last measured burst, U4.12 symbols
   * - 0x0B8
     - MON_PDL
     - RO
     - 0
     - ``pdl`` of the last measured burst, Q8.8 dB, sign-extended
   * - 0x0BC
     - MON_FREQ_ACQ
     - RO
     - 0
     - acquisition frequency of the last measured burst, LSB 2^-22 turns per
       symbol, 20 bits sign-extended
   * - 0x0C0
     - MON_FREQ_END
     - RO
     - 0
     - ``freq`` of the last measured burst, sign-extended
   * - 0x0C4
     - MON_EVM
     - RO
     - 0
     - 15:0 ``evm`` of the last measured burst, 31:16 running EVM, U0.16
   * - 0x0C8
     - MON_SNR
     - RO
     - 0
     - 15:0 ``snr`` of the last measured burst, 31:16 running SNR, Q8.8 dB
   * - 0x0CC
     - MON_CNT_LOCK
     - RO
     - 0
     - measured bursts with LOCKED set
   * - 0x0D0
     - MON_CNT_UNLOCK
     - RO
     - 0
     - measured bursts with LOCKED clear
   * - 0x0D4
     - MON_CNT_SLIP
     - RO
     - 0
     - sum of ``slips`` over measured bursts
   * - 0x0D8
     - MON_CNT_RESEED
     - RO
     - 0
     - sum of ``reseeds`` over measured bursts
   * - 0x0DC
     - MON_CNT_ERROR
     - RO
     - 0
     - measured bursts with a status other than OK
   * - 0x0E0
     - MON_CLEAR
     - WO
     - 0
     - write 1 to clear: 0 MON_CNT_LOCK, 1 MON_CNT_UNLOCK, 2 MON_CNT_SLIP,
       3 MON_CNT_RESEED, 4 MON_CNT_ERROR, 8 running EVM and SNR; reads 0
   * - 0x0E4
     - CAP_CTRL
     - RW
     - 0
     - 1:0 mode, 15:8 match, 19:16 status code, 30 CANCEL and 31 ARM
       (write 1, read 0)
   * - 0x0E8
     - CAP_STATUS
     - RO
     - 0
     - 2:0 state, 26:16 symbols per polarization captured
   * - 0x0EC
     - CAP_BURST
     - RO
     - 0
     - captured burst when FILLED, else 0: 7:0 tag, 15:8 ONU, 19:16 status
   * - 0x0F0
     - CAP_INDEX
     - RW
     - 0
     - 10:0 word index of the next CAP_DATA read
   * - 0x0F4
     - CAP_DATA
     - RO
     - 0
     - captured word at CAP_INDEX: 15:0 real, 31:16 imaginary, each
       sign-extended from 12 bits
   * - 0x800 + 8 n
     - CTX n word 0
     - RW
     - not cleared
     - 15:0 gain, 31:16 clock phase
   * - 0x804 + 8 n
     - CTX n word 1
     - RW
     - not cleared
     - 19:0 frequency, 31 valid

Counters wrap at 2^32.

The fields of QAM_CFG act on DP-16QAM bursts only. They are the step sizes
and the hand-off of the tap update and the window half-width of the blind
phase search (the Receiver Microarchitecture Specification, sections 7.7
and 7.8). ``bps_half``, like ``vv_half`` of CAR_CFG, must be at least 1, or
the last symbols of a burst whose end is not aligned to a sub-block are
derotated by a phase of zero.

A lane's DESKEW value d moves the lane in time: front-end sample k of the
lane is the lane's input interpolated at sample position k + d. A lane whose
ADC samples at time k + s instead of k is therefore aligned by d = -s.

10.3 Pre-compensation taps
--------------------------

PRECOMP 0 to 8 is a 9-tap half-symbol-spaced filter that the equalizer seed
convolves with the inverse Jones matrix. Tap 4 is the centre. Software
programs it with the transmit pulse's matched filter convolved with the
compensation of the link's nominal dispersion, scaled for unit symbol power
at the equalizer output when the gained input has the AGC target power.
The reset value is the identity.

``gd_coef`` of DISP_CFG is the group delay that the dispersion held in
PRECOMP gives a signal at a frequency offset, lambda^2 D L Rs^2 / c in
symbols per turn per symbol, and is programmed together with PRECOMP. The
following table gives the values for 340 ps/nm at 1550 nm.

.. list-table::
   :header-rows: 1

   * - Build
     - Symbol rate
     - ``gd_coef``
   * - P = 64
     - 25.6 GBd
     - 1C92 (1.7856)
   * - P = 8
     - 3.2 GBd
     - 0072 (0.0279)

The reset value 0 leaves the clock phase without a group-delay step, which
matches the PRECOMP reset value. A positive ``gd_coef`` moves the symbol
centres later for a positive ``freq``, which holds for link dispersion
D > 0 compensated by PRECOMP with the lane convention of section 4. A
receiver whose spectrum is mirrored (I and Q of a polarization swapped)
takes the negated value.

10.4 Monitor registers
----------------------

A measured burst is a burst whose report is filled by the monitor (9.1).
MON_BURST to MON_SNR and the MON_CNT counters are updated together in the
cycle in which the monitor fills the burst's report slot. The report's first
beat is valid on ``rpt_t*`` at least two cycles later, so a read issued after
a report has been seen returns the values of that burst or of a later one.
Reports that the sequencer fills (EARLY, MISSED, INVALID and COLLISION
without context) change no monitor register. MON_BURST bit 31 is set by the
first measured burst after reset.

The running EVM and SNR are exponential averages over the measured bursts
whose ``evm`` is not 0xFFFF. A clear of bit 8 of MON_CLEAR sets both to
zero. The first such burst after reset or after that clear loads its own
value x. Every later one updates
the running value v to v + floor((x - v) / 8), with x - v formed in 17 bits
signed (unsigned EVM, signed SNR). Bursts without measured symbols leave
both running values unchanged, and so does a measured burst whose ``evm``
reads 0xFFFF (an EVM of 0.99998 or more), because its report cannot be
told apart from a burst without measured symbols.

The MON_CNT counters wrap at 2^32. MON_CNT_SLIP and MON_CNT_RESEED add the
report's saturated ``slips`` and ``reseeds`` fields. A write to MON_CLEAR
honours ``pstrb`` (byte 0 for bits 0 to 4, byte 1 for bit 8) and takes
effect in the cycle in which its access completes. When a measured burst
updates a counter in that same cycle, the counter is cleared and then counts
that burst, so it reads the burst's increment (1, or the report's ``slips``
or ``reseeds``), and a cleared running value loads that burst's value. No
burst is therefore lost or counted twice by a clear. Bits of MON_CLEAR that
are written 0 leave their counter alone, and the existing counters of 10.2
(CNT_GRANT to CNT_UNMATCHED) are not cleared by any write.

10.5 Capture buffer
-------------------

The capture buffer holds the carrier-recovery output of one selected burst,
up to 1,024 symbol positions per polarization with 12-bit real and
imaginary parts in the symbol format (1.0 = 512, DP-QPSK decisions at
+/-362). Row r of the buffer is the main-path cycle that leaves as LLR beat r
of the burst (r = 0 is the beat with ``first`` set), and it holds every
position s = 0 to P - 1 of both polarizations, payload or not. Capture stops
after the burst's last LLR beat or after 1,024 / P rows (16 at P = 64, 128 at
P = 8), whichever comes first. Word i of the buffer is symbol position
n = floor(i / 2) = r P + s of polarization i mod 2 (0 for X, 1 for Y). Note
that the positions are those of the LLR beats, so a polarization delayed by
frame sync (8.4) is captured after the delay.

The states in CAP_STATUS are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - IDLE
     - nothing armed, no contents
   * - 1
     - ARMED
     - waiting for a burst that meets the mode
   * - 2
     - CAPTURING
     - rows of the selected burst are being written
   * - 3
     - PENDING
     - capture done, waiting for the burst's report
   * - 4
     - FILLED
     - contents readable, CAP_BURST holds the burst

A write with ARM set arms the buffer with the mode, match and status code of
that same write (after strobes). The modes are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Mode
     - Name
     - Burst captured
   * - 0
     - NEXT
     - the next burst with LLR beats
   * - 1
     - ONU
     - the next burst with LLR beats whose ONU ID equals ``match``
   * - 2
     - TAG
     - the next burst with LLR beats whose tag equals ``match``
   * - 3
     - STATUS
     - the next burst with LLR beats whose report status equals the status
       code

A burst is eligible when its first LLR beat is on ``llr_t*`` at least 8
cycles after the ARM write completes, and never when that beat came before
the write. In modes NEXT, ONU and TAG the buffer goes from ARMED to
CAPTURING with the burst's first beat, to PENDING after its last captured
row, and to FILLED in the cycle in which the monitor fills the burst's report
(10.4). In mode STATUS every eligible burst is captured, and at its report
the buffer goes to FILLED if the status matches and back to ARMED (symbol
count zero) if it does not. A burst whose first beat comes while the buffer
is PENDING is not captured. Bursts that end without LLR beats (EARLY, MISSED,
INVALID, COLLISION without context) are never captured, so mode STATUS never
fills on those codes.

CAP_STATUS gives the symbols per polarization captured so far (P times the
rows written). A CAP_DATA read in state FILLED of a word i below twice that
count returns the word with two wait states. Every other CAP_DATA read,
including any read while ARMED, CAPTURING or PENDING, completes without wait
states and returns zero. CAP_INDEX advances by one (modulo 2,048) after every
completed CAP_DATA read, and a write to CAP_INDEX sets it.

An ARM write in any state, including CAPTURING and PENDING, abandons the
current capture and its contents, sets the symbol count to zero and arms
with the new settings. The burst that was being captured cannot be selected
again, because its first beat has passed. A write with CANCEL set returns the
buffer to IDLE with a count of zero, and CANCEL wins when both bits are
written 1. Reset returns the buffer to IDLE with a count of zero and clears
CAP_CTRL, CAP_INDEX and CAP_BURST. The RAM contents are not cleared by reset,
but because a word is only read in state FILLED, below the count of the
capture that filled it, no word written before the reset is ever returned.

11. ONU context table
=====================

The table holds 256 entries of gain, clock phase, frequency and a valid bit.
It is read when a grant becomes the head grant (arming), written when a
received burst that ended in decision-directed lock leaves the monitor
(write-back of the report's gain, clk_phase and freq, valid set), and read
or written from APB. A burst that did not lock leaves its entry unchanged,
so one failed burst cannot spoil the next burst of the same ONU. An entry
that was not written since reset reads as zero.

The table is served one access per cycle in the fixed order write-back,
arming read, APB. An APB write changes the strobed bytes of one word and is
a read followed by a write of the entry, with no other access in between.
The bytes map onto the fields by their bit positions in 10.2, so a write of
byte 3 of word 1 alone changes the valid bit and leaves the frequency. Where
two requests meet on one entry, the outcome is therefore as follows:

* write-back and arming read: the arming read returns the written-back
  value;
* write-back and APB write: the strobed bytes of the APB word are written
  last and win, and the rest of the entry keeps the written-back value;
* write-back and APB read: the read returns the written-back value;
* arming read and APB write: the arming read returns the old value, and the
  APB write is forwarded as below.

A write-back or APB write to ONU n is also forwarded to every armed grant
and live acquisition context of ONU n that has not yet consumed the field,
including a record that changes hands in the cycle of the write (the match,
the move to the handover register and the handover itself). The gain is
consumed when the burst gain is measured (t0 + 16), the clock phase when
the clock line is judged (t0 + 40, a cycle earlier at P = 8), and the
frequency twice, for the seed when the clock line is judged and for the NCO
at handover. A field that was consumed is left alone, so each use takes
either the value the burst was armed with or a newer one, never a mix within
one field.

The last APB write that reaches each use is given in the following table,
as the cycle in which its ``pready`` is high. The cycles are counted from
``t_detect`` of the burst's report, and t0 is ``t_detect`` + 8. Every
write completing earlier reaches the use, and a write completing later
does not. A write-back counts as an APB write completing one cycle after
it, or two cycles after it when it meets the write half of an APB write.

.. list-table::
   :header-rows: 1

   * - Use
     - Fields
     - P = 64
     - P = 8
   * - Context gain (truncated burst)
     - gain
     - ``t_detect`` + 24
     - ``t_detect`` + 24
   * - Clock phase of a weak clock line
     - clock phase, valid
     - ``t_detect`` + 48
     - ``t_detect`` + 47
   * - Offset of the seed (``offset_seed_enable``)
     - frequency, valid
     - ``t_detect`` + 47
     - ``t_detect`` + 46
   * - Frequency prior of the NCO (``freq_prior_enable``)
     - frequency, valid
     - ``t_detect`` + 167, or + 168 when the start is placed after the
       first 16 symbols of its cycle
     - ``t_detect`` + 166

The gain, clock phase and frequency of the context are used as follows. The
gain replaces the measured gain when the burst's loss is placed in a cycle
up to t0 + 5, before its gain window (live cycles t0 + 2 to t0 + 5) ends.
The clock phase replaces the measured one when the clock line is weak and
the entry is valid, and the report then has CLK_FALLBACK set. When the line
is weak and the entry is not valid (for example on the first burst of an ONU
after reset), the measured phase is kept and CLK_FALLBACK stays clear,
because the context has no phase to offer. A weak line drops the burst's PMD
estimate in either case. The frequency is the NCO's starting point when
``freq_prior_enable`` is set and the entry is valid.

The frequency also centres the seed on the burst's offset when
``offset_seed_enable`` is set and the entry is valid (the Receiver
Microarchitecture Specification, section 7.7.2). The bit is clear at
reset, because the correction helps only when an ONU's offset changes
little from one burst to the next. Software should set it only for such
links: a stored offset that differs from the burst's own by more than the
offset itself makes the seed worse than no correction (a stored +2 GHz on a
-2 GHz burst leaves the rotation of an uncorrected 4 GHz burst). The largest
change at which the correction still gains was not measured. The seed is
otherwise centred on the local oscillator, which leaves two errors at an
offset f (turns per symbol). The PMD filter of the seed leaves the rotation
exp(j pi f tau p . sigma), and the dispersion of PRECOMP moves the symbol
centres by the group delay ``gd_coef`` f, which a clock phase measured on the
raw signal does not hold. With the stored offset, the group delay is added
to a measured clock phase (not to a clock phase taken from the context,
which already holds it), and every seed and trial tap set is
right-multiplied by exp(-j pi f tau p . sigma) with the signed Omega = tau p
of its half. The report's ``clk_phase`` and the written-back clock phase
are the phase used, with the step, so 8.3 holds as stated, and they differ
from the symbol centre of the raw signal by the group delay. The first
burst of an ONU after reset finds no valid entry and is received without
the correction. The correction and ``freq_prior_enable`` are independent.

Two limits follow from the timing of the table. A burst writes back after
its last LLR beat, about L + 224 cycles after its t0, while the next burst
takes the offset at its own t0 + 40. A burst that starts less than about
184 cycles after the end of the previous burst of its ONU therefore takes
the entry written before that burst, and after reset the second burst of
such a pair is also received without the correction. The clock phase in
CTX word 0 is the phase used, which holds the step only when the writing
burst applied one. A burst with a weak clock line takes that phase without
a step, so after a burst that wrote back without a valid entry (or with
the bit clear, or after software wrote word 0) it is sampled off by the
group delay of its offset.

12. Performance
===============

The receiver meets the following targets at P = 64. The README lists the
figures measured and the test that measured each.

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
     - Figure
   * - Acquisition
     - DP-QPSK, Es/N0 7 dB, uniform random polarization, DGD up to half a
       symbol, +/-2 GHz offset, 15 dB power spread, 128-cycle bursts,
       32-cycle guards
     - at least 99% of bursts in decision-directed lock with no cycle slip
   * - Penalty
     - DP-QPSK, 500 kHz combined linewidth. Measured at the nominal input
       level (16 LSB rms per lane) over an ADC floor of 1 LSB rms per lane,
       uniform random polarization, offsets uniform within +/-2 GHz, DGD
       uniform in 0 to 0.25 symbol, 340 ps/nm of dispersion with PRECOMP
       and ``gd_coef`` programmed for it, no PDL, CTRL at its reset value
       (``offset_seed_enable`` clear), 128-cycle bursts of one ONU and
       32-cycle guards
     - pre-FEC BER 1e-3 within 0.6 dB of theory
   * - Tracking
     - 1 Mrad/s polarization rotation, 1 dB above the acquisition point
     - no loss of lock
   * - Latency
     - every burst
     - fixed, 224 cycles (8.3), at most 224
   * - Seed
     - every confident preamble
     - normal within 0.5 degrees of the double-precision fit, seed unitary
       with determinant one within 8 LSB of the Jones format
