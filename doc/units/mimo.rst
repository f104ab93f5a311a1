7.6 osd_mimo
------------

The equalizer is a 2x2 butterfly of four complex FIR filters with nine
half-symbol-spaced taps. Each cycle it takes 2P gained samples per
polarization from the Farrow and delivers P symbols per polarization, exactly
9 cycles (``LAT_MIMO``) later. The sideband travels with the data.

Filter
~~~~~~

Output lane l of polarization o in a cycle is

  y_o[l] = sum_i sum_(k=0..8) h_(2o+i)[k] x_i[2l + 4 - k],

where i = 0 is the X input and i = 1 the Y input, and filter indices 0 to 3
are xx, xy, yx and yy. Sample index 2l + 4 - k counts from sample 0 of the
same input cycle, so lane 0 reaches four samples into the previous cycle and
lane P - 1 three samples into the next one. The convolution is therefore
continuous across cycles, and every output cycle waits one cycle for the
next input cycle. An input cycle with ``valid`` low enters as zeros, which
defines the samples that the first and last cycle of a stream reach.

Every real product (tap 16 bits, sample 12 bits) is kept at its full 28
bits, and the 36 products of an output part are summed exactly. The sum S
(1.0 = 2^22) gives the output as

  y = sat(floor((S + 2^12) / 2^13)),

that is, rounding half up to the symbol format (1.0 = 512), saturated to
-2048 and 2047.

Taps
~~~~

Taps are held in a load bank and a use bank. A set presented with
``taps.load`` in the cycle in which input cycle n is on ``in`` is used for
output cycle n and every later cycle, until the next load. A load takes
effect without a gap, and loads may come in consecutive cycles. The whole
set (4 x 9 complex taps) is always replaced at once, so no output cycle mixes
two sets. The output ``sb.epoch`` is ``taps.epoch`` of the set that produced
the cycle. Until the first load after reset the taps are zero.

Pipeline
~~~~~~~~

Every stage holds either the products or at most two adder levels. The
stages are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
   * - 1
     - input register, invalid cycles zeroed
   * - 2
     - current cycle, with the previous cycle's last four samples and the
       next cycle's first three (window of 2P + 7)
   * - 3
     - 16 x 12 products, taps of the use bank, epoch stamped
   * - 4
     - complex parts, then both inputs of each tap (two levels)
   * - 5
     - taps 0 to 3 and 4 to 7 (two levels)
   * - 6
     - one 33-bit level, rounding constant added to tap 8
   * - 7
     - final 33-bit level
   * - 8
     - scaling and saturation
   * - 9
     - output register

The last two additions exceed 32 bits, so each gets a stage of its own.

Verification notes
~~~~~~~~~~~~~~~~~~

A scratch testbench compared every output lane with a direct evaluation of
the formula above (integer arithmetic, same rounding and saturation) at
P = 8, 16, 32 and 64, over 400 cycles with random full-scale samples and
taps, random invalid cycles and random tap loads. It found no mismatch in
data, epoch or latency. The checker ``osd_mimo_sva`` asserts the latency,
the sideband and the epoch stamp.
