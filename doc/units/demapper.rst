7.9 osd_demapper
----------------

The demapper turns the recovered symbols into max-log LLRs and frames them
as LLR beats (section 8 of the interface specification). Its latency from
``in`` to the ``llr`` port is exactly 5 cycles (``LAT_DEMAP``), and the
output is registered. The unit holds no state except the beat framing.

7.9.1 Scale
~~~~~~~~~~~

The scale s is ``cfg.llr_scale_man`` when that register is nonzero and
``in.llr_scale`` otherwise. Both are U8.8 and stand for
2 sqrt(2) / sigma^2, so no divide is needed. The DP-16QAM scale s16 is
formed from s once per cycle with 1/sqrt(5) in U0.16 (29309) and is rounded
half up:

  s16 = floor((29309 s + 2^15) / 2^16).

The factor follows from 4 a / sigma^2 = (1 / sqrt(5)) (2 sqrt(2) / sigma^2)
with a = 1 / sqrt(10). Because s is at most 65,535, s16 is at most 29,309 and
fits in 15 bits.

7.9.2 LLRs
~~~~~~~~~~

Every LLR is the product of a signed operand g and a scale, rounded and
saturated in the same way:

  LLR = sat15(round(g c / 2^17)),

where round() rounds half away from zero, so that LLR(-g) = -LLR(g), and
sat15() clips to -15 and 15. The operand is built from y = Re(z) for bits 0
and 2 and from y = Im(z) for bits 1 and 3, in the symbol format
(1.0 = 512). The value 324 is 2 a in that format, rounded. The operands and
scales of each slot are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Slot b
     - Operand g
     - Scale c
   * - DP-QPSK burst, any payload symbol
     - 0, 1
     - y
     - s
   * - DP-QPSK burst, any payload symbol
     - 2, 3
     - none, LLR is 0
     -
   * - DP-16QAM burst, pilot
     - 0, 1
     - y
     - s
   * - DP-16QAM burst, pilot
     - 2, 3
     - none, LLR is 0
     -
   * - DP-16QAM burst, data symbol
     - 0, 1
     - y when abs(y) <= 324, else 2 y - 324 sign(y)
     - s16
   * - DP-16QAM burst, data symbol
     - 2, 3
     - 324 - abs(y)
     - s16

A burst is DP-16QAM when ``in.sb.fmt`` is 1, and a position is a pilot when
its ``in.pilot`` bit is set. Every slot of a position is zero when
``in.zero`` is set or the position's ``sym_valid`` bit is clear. For y from
-2048 to 2047 the 16QAM operands stay within 13 bits signed, and every
product fits in 30 bits.

7.9.3 Beat framing
~~~~~~~~~~~~~~~~~~

A beat is sent for every ``in`` cycle from the one with ``beat_first`` to the
one with ``beat_last``, both included, and for no other cycle. A window's
last cycle (``sb.last``) also closes the framing. The beat fields are given
in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - ``tdata`` slot 4s + b
     - LLR of bit b of X lane s (s < P) or Y lane s - P
   * - ``tuser`` sym_valid, pilot
     - ``in.sym_valid``, ``in.pilot`` (not cleared by ``in.zero``)
   * - ``tuser`` tag, onu, fmt
     - ``in.sb``
   * - ``tuser`` first
     - ``in.beat_first``
   * - ``tlast``
     - ``in.beat_last``

While ``tvalid`` is low, ``tdata``, ``tuser`` and ``tlast`` are zero. This
holds from the first cycle after a reset of any length, because the output
register takes no beat in a reset cycle.
``tready`` is ignored because the stream has no backpressure.

7.9.4 Pipeline
~~~~~~~~~~~~~~

The scale takes two stages to reach s16, while the operands wait beside it,
so each stage keeps one multiplier or two adder levels. The stages are
listed in the following table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Scale path
     - Symbol path
   * - 1
     - scale selection, register
     - input register
   * - 2
     - 29309 s
     - operands g of all four slots, slot class per position
   * - 3
     - rounding to s16
     - delay
   * - 4
     - c = s or s16 per slot class
     - g c
   * - 5
     -
     - rounding, saturation and masking into the output register

Stages 2 to 5 of one lane form the lane module ``osd_demapper_lane``, which
is placed P times (``g_lane[l]``). Each instance takes the X and Y symbols of
its lane, its 16QAM data flag and its mask from stage 1, and s and s16 from
stage 3. It returns the eight LLRs of its lane to the output register. The
input register, the scale path, the framing and the output register stay in
``osd_demapper``.

7.9.5 Verification notes
~~~~~~~~~~~~~~~~~~~~~~~~

The checker ``osd_demapper_sva`` asserts the framing (``first`` opens a
burst exactly once, ``tlast`` only with ``tvalid``, idle data and sideband
zero), the latency, and that first and last input beats carry a payload
symbol.
