=========================================
Ostuni-DSP Burst Coherent Receiver
=========================================

-----------------------------------
Interface and Register Specification
-----------------------------------

1. Overview
===========

Ostuni-DSP receives DP-QPSK upstream bursts at 25.6 GBaud from up to 256
ONUs, with P = 64 symbols per polarization per 400 MHz cycle. It acquires
gain, clock phase, polarization and carrier frequency from each burst's
2,048-symbol preamble and delivers 5-bit LLRs to an external FEC decoder,
together with one report per grant. The layout build has P = 8 and the same
cycle timeline. DP-16QAM is defined in the formats below but is not accepted
by this release (see 6.2).

All ports are synchronous to ``clk``. The module is ``osd_top`` with the
parameter ``P``.

2. Clock and reset
==================

The block has one clock domain. ``rst`` is synchronous and active high. While
``rst`` is high every port is idle: ``grant_tready``, ``pready``,
``llr_tvalid`` and ``rpt_tvalid`` are low, whatever state the flip-flops
came up in. The first cycle after ``rst`` is sampled low is a normal cycle in which
every port accepts transfers.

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

5. Burst format
===============

5.1 Symbols and pulse
---------------------

A burst is L cycles long (L P symbols per polarization). The first 32 cycles
(32 P symbols) are the preamble, and the rest is payload. QPSK symbol bits
(b0, b1) map to ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)`` on both
polarizations. The transmitter uses root-raised-cosine pulses with roll-off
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
     - ``fmt`` is 1 (DP-16QAM is not accepted by this release)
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
first preamble symbol.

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
where s = 0 to P - 1 are the X lanes and s = P to 2P - 1 the Y lanes. For
DP-QPSK, b = 0 is the in-phase bit and b = 1 the quadrature bit, and slots
b = 2 and 3 are zero. An LLR is positive when the bit is more likely 0. Its
LSB is 1 nat, ``LLR = 2 sqrt(2) Re(z) / sigma^2`` for b = 0 with unit symbol
energy and noise power ``sigma^2`` per complex symbol, rounded and saturated
to +/-15. Slots of positions that are not payload symbols are zero.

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

The position differs from the true symbol centre by the clock-phase error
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
     - reserved
     - zero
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
     - DGD from the taps, symbols, U4.12 (zero in this release)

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

10. Registers
=============

10.1 Access
-----------

Registers are 32 bits wide at word-aligned byte addresses. Writes honour
``pstrb``. Register accesses complete without wait states, and ONU context
accesses insert wait states until the table is reached. An access to an
address outside the map completes with ``pslverr`` high, a read returning
zero and a write changing nothing. Read-only registers ignore writes without
an error.

10.2 Map
--------

The register map is given in the following table. Reset values are in
hexadecimal. The reset value of STK_CFG depends on the build, because the
Stokes window holds 30 P vectors and the smaller window of the layout build
needs its own confidence limits. Builds with P below 64 take the P = 8 value.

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
       7 reseed_enable, 8 payload_stokes_enable, 9 trial_enable
   * - 0x008
     - STATUS
     - RO
     - 0
     - 4:0 grant_level, 9:8 ctx_busy, 10 burst_live, 20:16 report_level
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

11. ONU context table
=====================

The table holds 256 entries of gain, clock phase, frequency and a valid bit.
It is read when a grant becomes the head grant (arming), written when a
received burst that ended in decision-directed lock leaves the monitor
(write-back, all fields, valid set), and read or written from APB. A burst
that did not lock leaves its entry unchanged, so one failed burst cannot
spoil the next burst of the same ONU. An entry that was not written since reset reads
as zero.

The table is served one access per cycle in the fixed order write-back,
arming read, APB. An APB write changes one word and is a read followed by a
write of the entry, with no other access in between. Where two requests meet
on one entry, the outcome is therefore as follows:

* write-back and arming read: the arming read returns the written-back
  value;
* write-back and APB write: the APB word is written last and wins for its
  fields, and the other word keeps the written-back value;
* write-back and APB read: the read returns the written-back value;
* arming read and APB write: the arming read returns the old value, and the
  APB write is forwarded as below.

A write-back or APB write to ONU n is also forwarded to every armed grant
and live acquisition context of ONU n that has not yet consumed the field.
The gain is consumed when the burst gain is measured (t0 + 16), the clock
phase when the clock line is judged (t0 + 40), and the frequency at
handover. A field that was consumed is left alone, so a burst uses either
the value it was armed with or a newer one, never a mix within one field.

The gain, clock phase and frequency of the context are used as follows. The
gain replaces the measured gain when the burst is truncated before its gain
window ends. The clock phase replaces the measured one when the clock line is
weak. The frequency is the NCO's starting point when ``freq_prior_enable`` is
set and the entry is valid.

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
     - DP-QPSK, 500 kHz combined linewidth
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
