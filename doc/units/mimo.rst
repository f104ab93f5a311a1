7.6 osd_mimo
------------

The equalizer is a 2x2 butterfly of four complex FIR filters with nine
half-symbol-spaced taps. Each cycle it takes 2P gained samples per
polarization from the Farrow and delivers P symbols per polarization, exactly
9 cycles (``LAT_MIMO``) later. The sideband travels with the data. The input
window of a cycle can be moved by one sample either way, which applies the
half-symbol decision of the trial (4.1) to a whole burst.

Filter
~~~~~~

Output lane l of polarization o in a cycle is

  y_o[l] = sum_i sum_(k=0..8) h_(2o+i)[k] x_i[2l + 4 - k + s],

where i = 0 is the X input and i = 1 the Y input, filter indices 0 to 3 are
xx, xy, yx and yy, and s is the cycle's shift (-1, 0 or +1 samples). Sample
index 2l + 4 - k + s counts from sample 0 of the same input cycle, so lane 0
reaches up to five samples into the previous cycle and lane P - 1 up to four
samples into the next one. The convolution is therefore continuous across
cycles, and every output cycle waits one cycle for the next input cycle. An
input cycle with ``valid`` low enters as zeros, which defines the samples
that the first and last cycle of a stream reach.

Each complex product of tap c + jd (16 bits per part) and sample a + jb
(12 bits per part) is formed from three real products,

  re = c (a + b) - b (c + d),   im = c (a + b) + a (d - c),

with the sums c + d and d - c taken once per tap in the use bank and
a + b once per sample in the input register. Every part is exact, and the 36
complex products of an output are summed exactly. The sum S (1.0 = 2^22)
gives the output as

  y = sat(floor((S + 2^12) / 2^13)),

that is, rounding half up to the symbol format (1.0 = 512), saturated to
-2048 and 2047.

Shift
~~~~~

The shift is chosen in the window stage (stage 2), two cycles after the
input port, by the rules in the following table, taken in order.

.. list-table::
   :header-rows: 1

   * - Cycle in the window stage
     - Shift
   * - ``valid`` low
     - 0
   * - ``sb.trial`` high (trial replay)
     - the cycle's own ``sb.shift``
   * - window cycle 0 (``sb.active`` and ``sb.first`` high)
     - the pending decision, or 0 without one
   * - other cycle with ``sb.active`` high
     - the shift of its window cycle 0
   * - any other cycle
     - 0

A decision is pending from the cycle in which ``trial.decided`` is high for
``TRIAL_HOLD`` = 8 cycles, that cycle included, and a newer decision
replaces it. Window cycle 0 ends the pending decision, and a decision that
meets no window cycle 0 in that time is dropped. The fixed trial cycles put
``trial.decided`` at t0 + 169 and window cycle 0 in the window stage at
t0 + 173 to t0 + 175, 4 to 6 cycles later, so a decision always meets its
own window and never the next one, which comes at least 76 cycles later. Every
output cycle carries in ``sb.shift`` the shift that produced it, which
replaces the incoming ``sb.shift``. A reset clears the pending decision and
the window's shift.

Taps
~~~~

A set presented with ``taps.load`` in cycle t is written into the use bank
at the end of that cycle, with c + d and d - c of every tap, and the
products of cycle t + 1 use it. Those products belong to the input cycle
that was on ``in`` in cycle t - 2. An input cycle on ``in`` in cycle u is
therefore filtered with the newest set loaded in cycles up to and
including u + 2, and its output leaves in cycle u + 9, so a load in cycle t
first changes the output in cycle t + 7. A load takes effect without a gap,
and loads may come in consecutive cycles. The whole set (4 x 9 complex
taps) is always replaced at once, so no output cycle mixes two sets. The
output ``sb.epoch`` is ``taps.epoch`` of the set that produced the cycle,
stamped beside the products. Reset clears the taps in its own cycle and
takes no load there, so from the first cycle after it until the next load the
taps are zero and the stamped epoch is 0.

The trial runs on two sets: the set of shift 0 is loaded at t0 + 152 for
the replay cycles at the input at t0 + 150 and t0 + 151, and the set of
shift h at t0 + 154 for those at t0 + 152 and t0 + 153 (4.1). The rule above
gives each replay cycle its own set, and the equalizer needs no second use
bank. The burst's seed is loaded in the cycle in which window cycle 0 is on
``in``, except when the tap update has to build it at the handover (tap
update, 7.7.9).

The tap path is kept to one register so that the adaptive loops of the tap
update close in as few cycles as possible (7.7.4). The tap update holds
``taps.re``, ``taps.im`` and ``taps.epoch`` between loads, but the use bank
takes them only with ``taps.load``.

Pipeline
~~~~~~~~

Every stage holds either the products or at most two adder levels. The
stages are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
   * - 1
     - input register with a + b of every sample, invalid cycles zeroed
   * - 2
     - current cycle, with the previous cycle's last five samples and the
       next cycle's first four (window of 2P + 9), shift chosen and the
       2P + 7 samples of that shift selected
   * - 3
     - selected span, shift stamped
   * - 4
     - 16 x 13 and 17 x 12 products, three per complex product, taps of the
       use bank (c, c + d, d - c), epoch of the use bank stamped
   * - 5
     - complex parts, then both inputs of each tap (two levels)
   * - 6
     - taps 0 to 3 and 4 to 7 (two levels)
   * - 7
     - one 33-bit level, rounding constant added to tap 8
   * - 8
     - final 33-bit level
   * - 9
     - scaling and saturation, output register

The last two additions exceed 32 bits, so each gets a stage of its own. The
span is registered ahead of the products because a decision on
``trial.decided`` selects it in the same cycle.

Stages 4 to 9 of one output lane form the lane module ``osd_mimo_lane``,
which is placed 2P times (``g_pol[o].g_lane[l]``). Each instance takes the
18 samples of its lane from the span, with a + b, and the 18 taps of filters
2o and 2o + 1 from the use bank. The window, the shift and the use bank stay
in ``osd_mimo``.

Assertions
~~~~~~~~~~

The checker ``osd_mimo_sva`` holds the properties in the following table.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_valid_latency``
     - ``valid`` leaves exactly ``LAT_MIMO`` cycles after it entered
   * - ``a_sb_latency``
     - the sideband, epoch and shift aside, leaves with its data
   * - ``a_epoch_stamp``
     - the output epoch is that of the newest set loaded up to two cycles
       after the input cycle was on ``in``
   * - ``a_trial_shift``
     - a trial cycle leaves with the shift it came in with
   * - ``a_idle_shift``
     - a cycle that is neither trial nor active leaves with shift 0
   * - ``a_window_first_shift``
     - window cycle 0 leaves with the newest decision of the
       ``TRIAL_HOLD`` cycles up to its window stage, or 0
   * - ``a_window_shift_held``
     - every later cycle of a window has the shift of its cycle 0
   * - ``a_decided_before_window``
     - after the last replay cycle at the input (snapshot 1, shift h), the
       next window cycle 0 enters the input at least 2 cycles after a
       ``trial.decided``, and never before it

Verification notes
~~~~~~~~~~~~~~~~~~

The one-register tap path replaced a load, a next and a use bank, under
which a set applied to the input cycle on ``in`` in its load cycle. A
scratch testbench ran the two versions side by side, with the former fed
each tap load two cycles earlier, at P = 8 for 50,000 cycles and at P = 64
for 5,000 cycles, with random samples, taps (full-scale values included),
loads, sidebands, decisions and resets. It found no mismatch in data, valid
or sideband, epoch included, and the same run with a one- or three-cycle
offset mismatched in about every fifth cycle. The checker ``osd_mimo_sva``
with ``a_epoch_stamp`` in its new form held over the P = 8 run, except
``a_window_first_shift``, which the random decisions of that testbench
violate on both versions.

The three-multiplier product and the span register replaced a
four-multiplier product fed directly by the shift selection, with a register
after saturation. A scratch testbench ran the two versions side by side at
P = 8 for 100,000 cycles with random and full-scale samples and taps, random
loads, invalid cycles, trial and window sidebands, decisions and resets, and
found no mismatch in data, valid or sideband.

Before the shift was added, a scratch testbench compared every output lane
with a direct evaluation of the formula above (integer arithmetic, same
rounding and saturation) at P = 8, 16, 32 and 64, over 400 cycles with
random full-scale samples and taps, random invalid cycles and random tap
loads, and found no mismatch in data, epoch or latency. With the shift, a
scratch testbench of the equalizer and the tap update together compared
every output lane of trial, guard and window cycles with the formula at
P = 8 and P = 64, with trial replays at both shifts and window cycle 0
placed 0 to 4 cycles after the decision, and found no mismatch in data or
shift.
