7.8 osd_carrier
---------------

Carrier recovery takes the NCO-derotated equalizer output and delivers the
recovered symbols of both polarizations, framed for the demapper, exactly
``LAT_CARRIER`` = 24 cycles later. On the way it finds the first preamble
symbol and the polarization order (frame sync), tracks the carrier phase of
each equalizer output with a Viterbi-Viterbi estimator, resolves the quadrant
of each polarization on the known preamble, estimates the noise power for the
LLR scale, corrects cycle slips and the polarization order on the pilots and
returns decision-directed errors and a residual frequency to the tap update
and the NCO.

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
       ``llr_scale_man``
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
cycles, unchanged. ``rot.step_valid`` is not used, because the unit times the
NCO estimate by the window cycle (``T_NCO_VALID`` = 24).

7.8.2 Burst control
~~~~~~~~~~~~~~~~~~~

A burst starts with a valid input cycle that has ``sb.active`` and
``sb.first`` set. Its length L and detected start ``det_sample`` are taken
from that cycle, and c = ``det_sample / 2`` (rounded down) is the detected
first symbol. The unit counts window cycles itself and treats the burst as
live up to and including window cycle ``L + (c + 17) / P``, which is the
cycle of the latest possible payload end. The window that the sideband
marks (L + 1 + ceil(34 / P) cycles) always reaches that cycle.

A burst is truncated from the first cycle whose sideband has ``trunc`` set,
and it stays truncated to its end.

7.8.3 Frame sync
~~~~~~~~~~~~~~~~

Frame sync compares differential products of the received symbols with the
differential products of the known preamble, which makes it blind to the
carrier offset before the NCO estimate lands and to the phase of each
equalizer row. The candidates are the first-symbol positions
``q0 = c + e`` for ``e`` from -18 to +18 (the placement tolerance of 16
symbols and 2 symbols of Farrow offset), in both polarization orders.

For each position j and each equalizer output p (X or Y) the product
``d_p(j) = z_p(j) conj(z_p(j-1))`` is formed in the symbol format, shifted
right by 12 bits (1.0 = 64) and saturated to +/-511 in each component. Only
positions ``c + 19 <= j < 20 P`` take part, so every candidate sees the same
positions and all of them lie inside the preamble. With ``D_s(i)`` the
quarter-turn step from preamble symbol i - 1 to i of sequence s (PRE_X or
PRE_Y), the two correlations of a candidate are as follows:

* straight: ``C = sum_j d_X(j) conj(D_X(j - q0)) + d_Y(j) conj(D_Y(j - q0))``
* swapped: ``C = sum_j d_X(j) conj(D_Y(j - q0)) + d_Y(j) conj(D_X(j - q0))``

Both outputs share the carrier offset, so the two terms of an order add in
phase. Terms whose index ``j - q0`` falls outside 1 to 32P - 1 are zero.
Magnitudes are taken as ``max(|re|, |im|) + floor(min(|re|, |im|) / 2)``.
The candidate with the largest magnitude wins. A tie goes to the smaller q0,
then to the straight order. The energy E is the sum of the same magnitude
of every ``d_p(j)`` that takes part. Frame sync succeeds when E is nonzero
and

``|C| * 2^16 >= sync_min * E``

evaluated as ``|C| * 2^(16 - s) >= sync_min * floor(E / 2^s)`` with s = 7
at P = 64 and s = 4 at P = 8, so that the product fits a 16 x 16 multiplier.
On success ``q0`` and the order are those of the winner. On failure the
payload is placed at the detected start (q0 = c), the order is straight and
the burst is delivered with zero LLRs (section 7.8.6). The decision is
ready 14 cycles after window cycle 19 has entered (13 at P = 8), so before
window cycle 24 reaches the noise estimator.

7.8.4 Carrier phase
~~~~~~~~~~~~~~~~~~~

Each equalizer output has its own Viterbi-Viterbi phase. The symbols of a
cycle form P/4 sub-blocks of four lanes, and the sub-blocks of consecutive
cycles form one continuous sequence. Each symbol is raised to the fourth
power in two squarings. The square is formed as ``(re^2 - im^2) / 2^10``
and ``re im / 2^9`` (1.0 = 256) and the fourth power in the same way
(1.0 = 64), each saturated to 12 bits. A sub-block sum S_b is the sum of its
four fourth powers. It is zero for cycles before window cycle 24, for
truncated or idle cycles and for sub-blocks whose last position is at or past
the burst end ``q0 + L P``, so the estimate never mixes in symbols taken
before the NCO estimate or noise after the burst.

The window sum of sub-block b is ``W_b = S_(b-h) + ... + S_(b+h)`` with
``h = min(vv_half, 15, P/4)``, taken across lane and cycle boundaries. The raw
phase is ``theta_b = (angle(W_b) + 1/2) / 4`` turns, in 0 to 1/4, from an
11-iteration CORDIC. The half turn moves the fourth power of the QPSK points
(at -1) onto the positive axis.

The unwrapped phase follows ``phi_b = phi_(b-1) + wrap(theta_b -
theta_(b-1))``, where the wrap brings the step into -1/8 to +1/8 turn (a
14-bit signed difference). The first sub-block of window cycle 24 starts at
``phi = theta``. Within a cycle the steps are summed by a parallel prefix,
and the last phase of the previous cycle is the carry-in, so the phase is
one continuous sequence across lanes and cycles. Every two adjacent
sub-blocks, including the last of one cycle and the first of the next,
therefore differ by at most 1/8 turn. The checker asserts this on every
cycle from window cycle 24.

Each symbol is derotated by the phase of its sub-block,
``u = z exp(-j 2 pi phi_b)``. Cosine and sine come from a quarter-wave table
of 256 steps (1.0 = 4096), with the phase rounded to 10 bits. The product is
rounded to the symbol format and saturated to +/-2047.

7.8.5 Quadrant and noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both estimates use the preamble positions of window cycles 24 to 27 (4P
symbols per polarization). The cycles stop short of the preamble end,
because the first payload symbol can be in window cycle 31 and both results
must be ready when it leaves. The known symbol of an output is PRE_X or
PRE_Y at index ``j - q0``, with the sequences exchanged when the order is
swapped. For a known symbol ``(a + jb) / sqrt(2)`` the unit forms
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

``sigma^2 = (sum over both outputs and all 2P sub-blocks) / (6 P)``

in U4.12, computed as the sum over 8P times 4/3 and saturated at 0xFFFF. The
LLR scale is ``2 sqrt(2) / sigma^2`` in U8.8, saturated at 0xFFFF (also for
sigma^2 = 0). The reciprocal comes from a 256-step table of 1/m for the
normalized mantissa m in 1 to 2, refined by linear interpolation, so the
scale is within about 2^-12 of the exact value. When ``llr_scale_man`` is
nonzero it replaces the scale on ``out``.

7.8.6 Output framing
~~~~~~~~~~~~~~~~~~~~

Position j holds payload symbol ``n = j - q0 - 32 P`` when
``0 <= n < (L - 32) P``. The output fields are set as in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``x_re`` ... ``y_im``
     - derotated symbols with order and quadrant applied, every lane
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
       the beat is window cycle 24 or later
   * - ``llr_scale``
     - the burst's scale (7.8.5), or ``llr_scale_man`` when nonzero

The scale and quadrant are final from window cycle 31 on ``out``. Earlier
beats carry no payload symbols.

7.8.7 Pilots, slips and lock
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

7.8.8 Decision-directed errors and frequency feedback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gradient lanes are ``l = g P / NG`` for g = 0 to NG - 1, NG = min(P, 16).
For each, the error ``d - u`` against the nearest QPSK point (+/-362 in each
component) is rotated back by the carrier phase of its sub-block and the NCO
phase ``rot.phase + l rot.freq`` (``rot.freq`` scaled from 2^-22 to 2^-16
turns and rounded). The result is in the domain of the equalizer output
before the swap, rounded and saturated to +/-2047. ``err`` carries the
errors of window cycle n 25 cycles after ``in`` carried it, with
``sb.epoch`` of that cycle and ``cycle`` = n. ``err.valid`` is set when frame
sync succeeded, the burst is not truncated, n is at least 32 and the last
gradient lane of the cycle holds a symbol of the burst
(``n P + (NG - 1) P / NG < q0 + L P``). The preamble symbols in these
cycles are QPSK too and need no special case.

The residual frequency is the phase advance of each output over a cycle
(the sum of the unwrapped steps of its sub-blocks), averaged over X and Y,
converted to 2^-22 turns per symbol (times 64 / P) and shifted right by
``freq_fb_shift``. It is sent on ``ffb`` 20 cycles after the input cycle, with
that cycle's ``sb.epoch``, for window cycles n from 25 with ``(n + 1) P <= q0
+ L P``, when the burst is not truncated and frame sync succeeded.

7.8.9 Events
~~~~~~~~~~~~

The events are aligned with ``out`` and listed in the following table.

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``car_sync_done``
     - one-cycle pulse with the beat of window cycle 24
   * - ``car_sync_ok``, ``car_swap``
     - frame-sync result and order, updated with ``car_sync_done`` and held,
       and ``car_swap`` toggled by a pilot order correction (7.8.7)
   * - ``car_noise_valid``
     - one-cycle pulse with the beat of window cycle 31
   * - ``car_noise``
     - sigma^2 in U4.12, updated with ``car_noise_valid`` and held
   * - ``car_slip``
     - one-cycle pulse per corrected slip (7.8.7)
   * - ``car_locked``
     - lock as defined in 7.8.7

7.8.10 Pipeline
~~~~~~~~~~~~~~~

The stages are listed in the following table, counted in cycles after a
symbol enters on ``in``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
   * - Differential products for frame sync
     - 2
   * - Noise estimator and known preamble tap
     - 10
   * - Quadrant correlation tap
     - 18
   * - Unwrapped phase per sub-block
     - 19
   * - Cosine and sine, residual frequency on ``ffb``
     - 20
   * - Derotated symbols
     - 22
   * - ``out``
     - 24
   * - ``err``
     - 25

7.8.11 Limits
~~~~~~~~~~~~~

P must be a power of two from 8 to 64, so that a cycle holds at most one
pilot per polarization, and P = 8 and P = 64 are the builds that were
simulated. At P = 8 the window half-width is limited to two sub-blocks by the
one cycle of look-ahead. ``in.valid`` must be high in every cycle of a burst,
because the window cycles are counted in clock cycles. The frame-sync correlator is
the largest block of the unit (37 candidates, two orders, a P-input adder
tree each for the real and the imaginary part).
