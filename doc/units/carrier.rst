7.8 osd_carrier
---------------

Carrier recovery takes the NCO-derotated equalizer output and delivers the
recovered symbols of both polarizations, framed for the demapper, exactly
``LAT_CARRIER`` = 24 cycles later. On the way it finds the first preamble
symbol of each equalizer output and the polarization order (frame sync),
delays the earlier output by one symbol when the two are placed apart, tracks
the carrier phase of each equalizer output with a Viterbi-Viterbi estimator
(and with a 16-phase blind phase search on DP-16QAM payloads), resolves the
quadrant of each polarization on the known preamble, estimates the noise power
for the LLR scale, corrects cycle slips and the polarization order on the
pilots and returns decision-directed errors and a residual frequency to the
tap update and the NCO.

The unit is a fixed pipeline without stalls. Every per-burst decision is
taken while the burst is still in the pipeline, and the results are held in
registers until the next burst replaces them. The guards of at least 32
cycles keep two bursts from overlapping inside the 25 pipeline stages.

7.8.1 Ports
~~~~~~~~~~~

The ports are listed in the following table. Window cycle n is counted from
the cycle on ``in`` with ``sb.active`` and ``sb.first`` set, and position j
of a window is symbol lane ``j mod P`` of window cycle ``j / P``.

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst``
     - in
     - clock and synchronous reset
   * - ``cfg``
     - ``osd_cfg_if.unit``
     - ``sync_min``, ``vv_half``, ``freq_fb_shift``, ``slip_pilots``,
       ``llr_scale_man``, ``bps_half``
   * - ``in``
     - ``osd_sym_if.snk``
     - derotated equalizer outputs X and Y with the sideband
   * - ``rot``
     - ``osd_rot_if.snk``
     - NCO phase of lane 0 and step per symbol of the same cycle
   * - ``out``
     - ``osd_dem_if.src``
     - recovered symbols and framing, 24 cycles after ``in``
   * - ``err``
     - ``osd_err_if.src``
     - decision-directed errors of the gradient lanes
   * - ``ffb``
     - ``osd_ffb_if.src``
     - residual frequency for the NCO
   * - ``evt``
     - ``osd_evt_if.car``
     - frame sync, swap, slips, noise and lock

``out.valid`` and ``out.sb`` are ``in.valid`` and ``in.sb`` delayed by 24
cycles, unchanged. The format of a burst (``sb.fmt``, 0 for DP-QPSK and 1 for
DP-16QAM) is taken from its window cycle 0. ``rot.step_valid`` is not used,
because the unit times the NCO estimate by the window cycle ``T_NCO_VALID`` of
``osd_pkg``. Below, T stands for ``T_NCO_VALID``.

7.8.2 Burst control
~~~~~~~~~~~~~~~~~~~

A burst starts with a valid input cycle that has ``sb.active`` and
``sb.first`` set. Its length L and detected start ``det_sample`` are taken
from that cycle, and c = ``det_sample / 2`` (rounded down) is the detected
first symbol. The unit counts window cycles itself and treats the burst as
live up to and including window cycle ``L + (c + 17) / P``, which is the
cycle of the latest possible payload end (the later output placed at
c + 18). The window that the sideband
marks (L + 1 + ceil(34 / P) cycles) always reaches that cycle.

A burst is truncated from the first cycle whose sideband has ``trunc`` set,
and it stays truncated to its end.

7.8.3 Frame sync
~~~~~~~~~~~~~~~~

Frame sync compares differential products of the received symbols with the
differential products of the known preamble, which makes it blind to the
carrier offset before the NCO estimate lands and to the phase of each
equalizer row. Each equalizer output is placed on its own, at a first-symbol
position ``c + e`` with ``e`` from -18 to +18 (the placement tolerance of 16
symbols, one symbol of polarization skew and the half-symbol shift), and the
two placements of a burst differ by at most one symbol.

For each position j and each equalizer output p (X or Y) the product
``d_p(j) = z_p(j) conj(z_p(j-1))`` is formed in the symbol format, shifted
right by 12 bits (1.0 = 64) and saturated to +/-511 in each component. Only
positions ``c + 19 <= j < 20 P`` take part, so every candidate sees the same
positions and all of them lie inside the preamble. With ``D_s(i)`` the
quarter-turn step from preamble symbol i - 1 to i of sequence s (PRE_X or
PRE_Y), output p is correlated with sequence s at each offset e:

``R_ps(e) = sum_j d_p(j) conj(D_s(j - c - e))``

Terms whose index ``j - c - e`` falls outside 1 to 32P - 1 are zero. A
candidate is an order, the position f of the later output (``q0 = c + f``)
and a skew k, with the following correlations:

.. list-table::
   :header-rows: 1

   * - k
     - Placement
     - Straight order
     - Swapped order
   * - 0
     - both outputs at q0
     - ``R_XX(f) + R_YY(f)``
     - ``R_XY(f) + R_YX(f)``
   * - 1
     - equalizer output X at q0 - 1, Y at q0
     - ``R_XX(f - 1) + R_YY(f)``
     - ``R_XY(f - 1) + R_YX(f)``
   * - 2
     - equalizer output X at q0, Y at q0 - 1
     - ``R_XX(f) + R_YY(f - 1)``
     - ``R_XY(f) + R_YX(f - 1)``

Here ``R_XY`` is equalizer output X against PRE_Y. Skewed candidates need f - 1 >= -18.
Both outputs share the carrier offset, so the two terms of a candidate add in
phase. Magnitudes are taken as ``max(|re|, |im|) + floor(min(|re|, |im|)
/ 2)``. The metric M(f) of a position is the largest magnitude of its (up to
six) candidates, a tie going to the straight order and then to k = 0, 1, 2.
The winner is the position with the largest M, a tie going to the smaller
f. The runner-up R is the largest M(f') over the positions with
``|f' - f| >= 2``, so it never shares a placement with the winner.

The energy E is the sum of the same magnitude of every ``d_p(j)`` that takes
part. Frame sync succeeds when E is nonzero and both of the following hold
for the winner:

* ``M(f) * 2^16 >= sync_min * E``, evaluated as ``M(f) * 2^(16 - s) >=
  sync_min * floor(E / 2^s)`` with s = 7 at P = 64 and s = 4 at P = 8, so that
  the product fits a 16 x 16 multiplier
* ``M(f) >= 2 R``

``sync_min`` is therefore the smallest accepted ratio M / E in U0.16. A
clean preamble gives a ratio near 1.0 (about 0.9 at Es/N0 of 7 dB), and the
ratio can exceed 1.0 slightly because the magnitude approximation
overestimates a magnitude by up to 12% at some angles, so no setting of ``sync_min``
makes a clean burst fail. A preamble whose symbols are unrelated to PRE_X and
PRE_Y (a corrupted preamble) gives ratios of a few times 1 / sqrt(N), where N
is the number of terms, which stays below 0.25 at P = 8 and 0.1 at P = 64.
With ``sync_min`` = 0x6000 (0.375) such a burst must fail in both builds, and
it also fails the second rule.

The second rule refuses line and point preambles. Such a preamble correlates
with the known steps almost as well at other offsets (the LFSR bit stream
shifted by seven symbols has nearly the same steps), so its best placement
cannot be trusted, and the burst ends in SYNC_FAIL. With a normal preamble
the runner-up is a sidelobe of the sequences at about a quarter of the peak,
so M / R is near 4 at high SNR and stays above about 3.5 at P = 64 and 2.2 at
P = 8 at Es/N0 of 7 dB.

The differential product of one position and output, its scaling and the
magnitude that enters E form the lane module ``osd_car_sync_lane``, which is
instantiated 2P times.

On success ``q0``, the order and the skew are those of the winner. On
failure the payload is placed at the detected start (q0 = c), the order is
straight, there is no skew, and the burst is delivered with zero LLRs
(section 7.8.8). The decision is ready ``SYNC_LAT`` = 15 cycles after window
cycle 19 has entered (14 at P = 8), before the noise tap reaches window
cycle T.

7.8.4 Polarization skew
~~~~~~~~~~~~~~~~~~~~~~~

When the winner has k = 1 or 2, the earlier equalizer output is delayed by
one symbol after its derotation (7.8.5): its lane l is taken from lane l - 1
of the same cycle, and lane 0 from lane P - 1 of the previous cycle. Both
outputs then hold their symbol n at position q0 + n, so every later rule
uses q0 alone. Each output keeps its own position for everything that is
done before the delay (carrier phase gating, quadrant and noise, and the
errors of 7.8.10). The delay is set with the order when window cycle T leaves
on ``out``, so it applies from window cycle T + 1 and never moves a payload
symbol. ``evt.car_skew`` reports the delayed polarization in the order
applied on ``out`` (1 for X, 2 for Y), so it follows a pilot order
correction.

7.8.5 Carrier phase
~~~~~~~~~~~~~~~~~~~

Each equalizer output has its own Viterbi-Viterbi phase. The symbols of a
cycle form P/4 sub-blocks of four lanes, and the sub-blocks of consecutive
cycles form one continuous sequence. Each symbol is raised to the fourth
power in two squarings. The square is formed as ``(re^2 - im^2) / 2^10``
and ``re im / 2^9`` (1.0 = 256) and the fourth power in the same way
(1.0 = 64), each saturated to 12 bits. A sub-block sum S_b is the sum of its
four fourth powers. It is zero for cycles before window cycle T, for
truncated or idle cycles and for sub-blocks whose last position is at or past
the end of the output's own burst (its own position plus L P), so the estimate never mixes in symbols taken
before the NCO estimate or noise after the burst.

The two squarings of one symbol form the lane module ``osd_car_vv_lane``,
which is instantiated P times per output.

The window sum of sub-block b is ``W_b = S_(b-h) + ... + S_(b+h)`` with
``h = min(vv_half, 15, P/4)``, taken across lane and cycle boundaries. The raw
phase is ``theta_b = (angle(W_b) + 1/2) / 4`` turns, in 0 to 1/4, from an
11-iteration CORDIC. The half turn moves the fourth power of the QPSK points
(at -1) onto the positive axis.

On a DP-16QAM burst the raw phase of every sub-block of window cycle
``T_PAYLOAD`` (32) and later comes from the blind phase search of section
7.8.6 instead. Both sources share one reference, in which the QPSK points
lie at 45 degrees and the 16QAM grid on the axes, and both give theta in 0
to 1/4 turn. The unwrapping below does not depend on the source, so the
phase runs on across the switch without a jump.

The unwrapped phase follows ``phi_b = phi_(b-1) + wrap(theta_b -
theta_(b-1))``, where the wrap brings the step into -1/8 to +1/8 turn (a
14-bit signed difference). The first sub-block of window cycle T starts at
``phi = theta``. Within a cycle the steps are summed by a parallel prefix,
and the last phase of the previous cycle is the carry-in, so the phase is
one continuous sequence across lanes and cycles. Every two adjacent
sub-blocks, including the last of one cycle and the first of the next,
therefore differ by at most 1/8 turn. The checker asserts this on every
cycle from window cycle T, in both formats. The first sub-block of window
cycle 32 of a DP-16QAM burst takes its step from the last Viterbi-Viterbi
phase of window cycle 31.

Each symbol is derotated by the phase of its sub-block,
``u = z exp(-j 2 pi phi_b)``. Cosine and sine come from a quarter-wave table
of 256 steps (1.0 = 4096), with the phase rounded to 10 bits. The product is
rounded to the symbol format and saturated to +/-2047.
The products, the rounding and the two registers that follow for one symbol
of one output form the lane module ``osd_car_derot_lane``, which is
instantiated 2P times.

7.8.6 Blind phase search
~~~~~~~~~~~~~~~~~~~~~~~~

Each equalizer output has its own search, which tries 16 test phases of k/64
turn (k = 0 to 15) and keeps the one whose rotated symbols lie closest to
their constellation. The search runs on every burst, but its result is used
only as stated in section 7.8.5.

**Symbol class.** Position j of equalizer output p holds a data symbol when
the burst is a DP-16QAM burst and the payload index ``n = j - q_p - 32 P``
satisfies ``0 <= n < (L - 32) P`` and ``n mod 64 != 0``. Here q_p is the own
position of the output (q0, or q0 - 1 for the delayed output of a skewed
burst). Every other position, preamble and pilots included, is a QPSK
position. The class does not depend on the polarization order, because both
polarizations have their pilots and preamble at the same positions.

**Test rotations.** The constants ``C_k = round(256 cos(2 pi k / 64))`` and
``S_k = round(256 sin(2 pi k / 64))`` are listed in the following table.

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - ``C_k``
     - 256
     - 255
     - 251
     - 245
     - 237
     - 226
     - 213
     - 198
     - 181
     - 162
     - 142
     - 121
     - 98
     - 74
     - 50
     - 25
   * - ``S_k``
     - 0
     - 25
     - 50
     - 74
     - 98
     - 121
     - 142
     - 162
     - 181
     - 198
     - 213
     - 226
     - 237
     - 245
     - 251
     - 255

Every symbol z (symbol format, 1.0 = 512) is rotated by -k/64 turn:

``r_re = floor((z_re C_k + z_im S_k + 128) / 256)``

``r_im = floor((z_im C_k - z_re S_k + 128) / 256)``

The rotated components stay within +/-2896 and are not saturated. Note that
``C_(16-k) = S_k`` exactly, so the rotations of k and 16 - k share their
four products. Each product is a sum of shifted symbols over the canonical
signed digits of its constant (``TEST_PLUS`` and ``TEST_MINUS``), with at
most five digits per constant.

**Distance.** For each component, with ``a = |r_re|`` or ``|r_im|``, the
level is 162 when ``a < 324`` and 486 otherwise at a data position, and 362
at a QPSK position. The distance is ``d = min(|a - level|, 255)``, and the
metric of the symbol is ``m = d_re^2 + d_im^2``. The offset ``a - level`` is
formed by one adder from the ones' complement of a negative component, and
the square of a negative offset takes the missing one as an extra row of
the squarer. The rotations and metrics of one symbol form a lane module
(``osd_car_bps_lane``), which is instantiated P times per output.

**Sub-block sums.** The metric of sub-block b at test phase k is

``M_b(k) = floor((m_0 + m_1 + m_2 + m_3) / 16)``

over its four symbols, in 0 to 32512. It is zero for every sub-block that
the Viterbi-Viterbi sums leave out (section 7.8.5): cycles before window
cycle T, truncated or idle cycles, and sub-blocks whose last position is at
or past ``q_p + L P``.

**Window and decision.** The window sum is ``W_b(k) = M_(b-h)(k) + ... +
M_(b+h)(k)`` with ``h = min(bps_half, 15, P/4)``, taken across lane and
cycle boundaries in the same way as the Viterbi-Viterbi window. The winner
k_b is the smallest k whose ``W_b(k)`` is the smallest of the 16, and the
raw phase is ``theta_b = k_b / 64`` turn (``k_b * 1024`` in units of 2^-16
turn). A window whose sub-blocks are all left out therefore gives theta = 0.

**Burst end.** A window near the end of a burst keeps the sub-blocks that
are still inside it and adds zero for the others. The last sub-block of an
output holds payload symbols but is left out when ``q_p + L P`` is not a
multiple of four, so ``bps_half`` must be at least 1 for those symbols to get
a searched phase. The same holds for ``vv_half`` on DP-QPSK bursts.

7.8.7 Quadrant and noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both estimates use the preamble positions of the window cycles T to
``EST_LAST``, which are ``EST_CYCLES`` cycles. The window starts with the NCO
estimate and stops short of the preamble end, because the first payload
symbol can be in window cycle 31 and both results must be final on ``out``
from that beat. The quadrant of the last window cycle is decided 7 cycles
after the cycle reaches the quadrant tap (stage 18), and the LLR scale 17
cycles after it reaches the noise tap, so the window ends no later than
window cycle 29 (``EST_END``). ``EST_CYCLES`` is 4 when cycles T to T + 3 fit,
otherwise 2 or 1, as in the following table.

.. list-table::
   :header-rows: 1

   * - ``T_NCO_VALID``
     - Window cycles
     - ``EST_CYCLES``
     - Noise tap (``S_NOISE``)
   * - 24
     - 24 to 27
     - 4
     - 10
   * - 28
     - 28 and 29
     - 2
     - 8

The noise tap is placed as late as the scale allows, at stage
``T_PAYLOAD - 1 + 23 - 17 - EST_LAST``, and frame sync must have decided
before window cycle T reaches it. Only cycles in which every position of both
outputs is a preamble position take part in the noise estimate. The known
symbol of an output is PRE_X or PRE_Y at the index counted from the output's
own position (q0, or q0 - 1 for the delayed output), with the sequences
exchanged when the order is swapped. For a known symbol ``(a + jb) / sqrt(2)`` the unit forms
``z (a - jb)``, which is sqrt(2) z conj(p).

The quadrant of an output is found from

``A = sum_b exp(-j 2 pi phi_b) sum_(i in b) z_i (a_i - j b_i)``

and is 0, 1, 2 or 3 when Re A, Im A, -Re A or -Im A is the largest of the
four (the real axis wins a tie of magnitudes). The symbol then sits at
``p j^k``, so the output polarization is ``u j^-k``. Output X carries
equalizer output X in the straight order and equalizer output Y when
swapped, each with its own quadrant.

The noise power per complex symbol is estimated on the symbols before
derotation. Each sub-block fits its own phase, so
``sum |z_i|^2 - |sum z_i (a_i - j b_i)|^2 / 8`` has the expected value
``3 sigma^2``, and

``sigma^2 = (sum over both outputs and all EST_CYCLES P / 2 sub-blocks) /
(1.5 EST_CYCLES P)``

in U4.12, computed as the sum over 2 ``EST_CYCLES`` P times 4/3 and saturated
at 0xFFFF. The
LLR scale is ``2 sqrt(2) / sigma^2`` in U8.8, saturated at 0xFFFF (also for
sigma^2 = 0). The reciprocal comes from a 256-step table of 1/m for the
normalized mantissa m in 1 to 2, refined by linear interpolation, so the
scale is within about 2^-12 of the exact value. When ``llr_scale_man`` is
nonzero it replaces the scale on ``out``.

Both estimates work on sub-blocks of four symbols. The known-symbol
correlation of one sub-block is the module ``osd_car_known_block``, which
the sub-block modules ``osd_car_quad_block`` (with the derotation by phi_b)
and ``osd_car_noise_block`` (with the residual power) both contain. Each is
instantiated P / 2 times, once per sub-block and output.

7.8.8 Output framing
~~~~~~~~~~~~~~~~~~~~

Position j holds payload symbol ``n = j - q0 - 32 P`` of both polarizations
when ``0 <= n < (L - 32) P``, with q0 the position of the later output. The output fields are set as in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``x_re`` ... ``y_im``
     - derotated symbols with skew delay, order and quadrant applied, every
       lane
   * - ``sym_valid[k]``
     - lane k holds a payload symbol
   * - ``pilot[k]``
     - lane k holds a payload symbol with n mod 64 = 0
   * - ``beat_first``
     - the beat holds n = 0
   * - ``beat_last``
     - the beat holds n = (L - 32) P - 1
   * - ``zero``
     - the burst is truncated from this cycle on, or frame sync failed and
       the beat is window cycle T or later
   * - ``llr_scale``
     - the burst's scale (7.8.7), or ``llr_scale_man`` when nonzero

The scale and quadrant are final from window cycle 31 on ``out``. Earlier
beats carry no payload symbols. The quadrant decision is applied in the
cycle in which it is made, one cycle ahead of the pilot logic. The checker
asserts that the quadrant of a burst is decided no later than its first
payload beat.

7.8.9 Pilots, slips and lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each pilot of an output polarization is compared with the known pilot (PIL_X
or PIL_Y, pilot m = n / 64) by its quadrant. The comparison is made on the
symbol before the quadrant correction and against the current correction,
so a correction in flight is never counted twice. A pilot that agrees ends
a run. A pilot that is off by the same nonzero quarter turn as the previous
one extends the run. When the run reaches ``slip_pilots`` pilots (0 counts as
1), the quadrant of that polarization moves by that quarter turn,
``evt.car_slip`` pulses and the run restarts. The correction applies from the
second beat after the beat that holds the deciding pilot. A slip on both
polarizations in one beat gives two pulses in consecutive cycles, and a slip
decided on a pilot of the last beat of a burst is reported one or two cycles
after that beat.

Because PIL_X and PIL_Y differ, the pilots also check the polarization order.
For each pilot the unit also forms the quarter-turn offset of each output
against the other output's sequence. A pilot that misses its own sequence on
either output while both of these offsets equal those of the previous
counted pilot extends an order run. A pilot that fits its own sequence
leaves the run as it is if the offsets are unchanged and ends it otherwise,
because the two pilot sequences often differ by a steady quadrant over a few
pilots. When the run reaches ``slip_pilots + 1`` pilots, the outputs are
exchanged, each takes the offset it showed against the other sequence as its
quadrant, the slip runs restart and ``evt.car_swap`` toggles. The exchange
applies from the same beat as a slip correction would.

The unit is locked (``evt.car_locked``) from the quadrant decision of a burst
whose frame sync succeeded and whose noise estimate is at most 1.0
(``LOCK_NOISE``, Es/N0 of 0 dB). A slip correction or an exchange of the
outputs clears the lock. It is set
again after ``slip_pilots`` consecutive pilot beats in which both
polarizations agree. It is cleared when the next burst's window cycle 0
leaves on ``out``.

7.8.10 Decision-directed errors and frequency feedback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision-directed errors are taken at the raw phase theta_b of 7.8.5, in
stage ``S_ANGLE``, which is the first point at which the carrier phase of a
symbol is known. The unwrapped phase phi_b differs from theta_b by whole
quarter turns only, and both constellations are unchanged by a quarter
turn, so the error turned back into the equalizer-output domain does not
depend on the unwrapping. Frame alignment, the quadrant, the pilots, the
order and the skew delay are not needed for it.

The gradient lanes are ``l = g P / NG`` for g = 0 to NG - 1, NG = min(P, 16).
Lane g of ``err`` belongs to equalizer output lane g P / NG of window cycle
``err.cycle``, for both polarizations, and each error is formed on the
equalizer output that produced the symbol. The results of frame sync enter
as follows:

* The skew delay (7.8.4) is applied after the errors are taken, so it never
  moves an error to another lane. The symbol class of a lane of the delayed
  output is taken at that output's own position (q0 - 1), so the class
  follows the symbol that the lane really holds.
* The polarization order (7.8.3 and 7.8.9) is not applied, because the error
  stays in the domain of the equalizer's own outputs and a decision needs
  no known symbol. Error X always belongs to equalizer output X.
* The validity rule below uses the position of the earlier output.

For each gradient lane, with z the symbol on ``in`` and theta the raw phase
of its sub-block (``theta_b`` in units of 2^-16 turn, 0 to 16383), the
error is formed in three steps:

1. ``u = z exp(-j 2 pi theta)``, with cosine and sine from the table of
   7.8.5 and the product rounded and saturated as there.
2. The deviation ``d - u`` per component. At a data position (section
   7.8.6, taken at the lane's own equalizer position) d is 486 for
   ``u >= 324``, 162 for ``0 <= u < 324``, -162 for ``-324 < u < 0`` and
   -486 for ``u <= -324``. At every other position, and on every DP-QPSK
   burst, d is 362 for ``u >= 0`` and -362 otherwise.
3. ``e = (d - u) exp(j 2 pi (theta + psi_l))``, where ``psi_l = rot.phase +
   floor((l rot.freq + 32) / 64)`` is the NCO phase of lane l in 2^-16 turn
   (``rot.freq`` in 2^-22 turn, both of the input cycle of the symbol).
   Cosine and sine come from the table of 7.8.5, each component is the sum
   of two products floored by 2^12, and the result is saturated to +/-2047.

``err`` carries the errors of window cycle n ``S_ERR`` = 21 cycles after
``in`` carried it, with ``sb.epoch`` of that cycle and ``cycle`` = n.
``err.valid`` is set when frame sync succeeded, the burst is not truncated,
n is at least 32 and the last gradient lane of the cycle holds a symbol of
the burst on both outputs (``n P + (NG - 1) P / NG < q_e + L P``, with q_e
the position of the earlier output, q0 - 1 for a skewed burst and q0
otherwise).

The five stages after ``S_ANGLE`` are the fewest that the stage rule
allows, as the following table shows.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
   * - 17
     - cosine and sine of theta, lane NCO phase psi_l
   * - 18
     - products z cos and z sin, angle theta + psi_l
   * - 19
     - u, the decision and d - u, cosine and sine of theta + psi_l
   * - 20
     - products of d - u with that cosine and sine
   * - 21
     - sums, floor and saturation on ``err``

In stage 19 the rounded sum u, the compares that choose d, the saturation
compares and the differences d - u for every candidate level are all formed
from the product sum side by side, and a multiplexer picks the result, so
the stage holds two adder levels. The result equals the sequential
definition above.

Stages 18 to 21 of one gradient lane and output, with the register of theta
in stage 17, form the lane module ``osd_car_err_lane``, which is
instantiated 2 NG times. The cosine and sine of theta and the lane NCO phase
stay in ``osd_car_err``, because the lanes of one sub-block or of one lane
index share them.

Note that derotating by phi_b instead of theta_b gives the same error except
where the rounding of u meets an exact tie or u is exactly 0, because the
rounding is not symmetric under negation.

The residual frequency is the phase advance of each output over a cycle (the
sum of the unwrapped steps of its sub-blocks), averaged over X and Y,
converted to 2^-22 turns per symbol (times 64 / P) and shifted right by
``freq_fb_shift``. It is sent on ``ffb`` 20 cycles after the input cycle, with
that cycle's ``sb.epoch``, for window cycles n from T + 1 with ``(n + 1) P <=
q_e + L P``, when the burst is not truncated and frame sync succeeded. On a
DP-16QAM payload the steps, and so the residual frequency, come from the blind
phase search.

7.8.11 Events
~~~~~~~~~~~~~

The events are aligned with ``out`` and listed in the following table.

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``car_sync_done``
     - one-cycle pulse with the beat of window cycle T
   * - ``car_sync_ok``, ``car_swap``
     - frame-sync result and order, updated with ``car_sync_done`` and held,
       and ``car_swap`` toggled by a pilot order correction (7.8.9)
   * - ``car_noise_valid``
     - one-cycle pulse with the beat of window cycle 31
   * - ``car_noise``
     - sigma^2 in U4.12, updated with ``car_noise_valid`` and held
   * - ``car_slip``
     - one-cycle pulse per corrected slip (7.8.9)
   * - ``car_locked``
     - lock as defined in 7.8.9
   * - ``car_skew``
     - 0 no skew, 1 X delayed, 2 Y delayed by one symbol (7.8.4), updated
       with ``car_sync_done``, held, and exchanged with ``car_swap``

7.8.12 Pipeline
~~~~~~~~~~~~~~~

The stages are listed in the following table, counted in cycles after a
symbol enters on ``in``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
   * - Differential products for frame sync
     - 2
   * - Rotated test symbols of the blind phase search
     - 3
   * - Symbol classes of the search taken from frame sync (``S_CLASS``)
     - 3
   * - Squared search distances
     - 5
   * - Search sub-block sums
     - 7
   * - Noise estimator and known preamble tap (``S_NOISE``)
     - 10 (8 with T = 28)
   * - Search window sums
     - 12
   * - Raw phase of either source, search winner (``S_ANGLE``)
     - 16
   * - Quadrant correlation tap
     - 18
   * - Decision-directed deviations d - u (7.8.10)
     - 19
   * - Unwrapped phase per sub-block
     - 19
   * - Cosine and sine, residual frequency on ``ffb``
     - 20
   * - Derotated symbols
     - 22
   * - ``err`` (``S_ERR``)
     - 21
   * - Skew delay, order and quadrant
     - 23
   * - ``out``
     - 24
   * - Quadrant decision of the last window cycle
     - 25

7.8.13 Limits
~~~~~~~~~~~~~

P must be a power of two from 8 to 64, so that a cycle holds at most one pilot
per polarization, and P = 8 and P = 64 are the builds that were simulated. At
P = 8 the window half-width of both the Viterbi-Viterbi estimator and the
blind phase search is limited to two sub-blocks by the one cycle of
look-ahead. ``in.valid`` must be high in every cycle of a burst, because the
window cycles are counted in clock cycles. The frame-sync correlator is the
largest block of the unit (37 offsets, four correlations, a P-input adder tree
each for the real and the imaginary part, and 218 candidates).