7.9 osd_demapper
----------------

The demapper turns the recovered DP-QPSK symbols into max-log LLRs and
frames them as LLR beats (section 8 of the interface specification). Its
latency from ``in`` to the ``llr`` port is exactly 5 cycles
(``LAT_DEMAP``), and the output is registered. The unit holds no state
except the beat framing.

LLRs
~~~~

For DP-QPSK the max-log LLR of the in-phase bit is proportional to Re(z) and
that of the quadrature bit to Im(z). With z in the symbol format
(1.0 = 512) and the scale s in U8.8, the LLR in nats is

  LLR_b0 = sat15(round(Re(z) s / 2^17)),  LLR_b1 = sat15(round(Im(z) s / 2^17)),

where round() rounds half away from zero, so that LLR(-z) = -LLR(z), and
sat15() clips to -15 and 15. The scale is ``cfg.llr_scale_man`` when that
register is nonzero and ``in.llr_scale`` otherwise. Slots b = 2 and 3 are
zero. Both LLRs of a position are zero when ``in.zero`` is set or the
position's ``sym_valid`` bit is clear. No divide is involved, because the
carrier delivers the scale as 2 sqrt(2) / sigma^2.

Beat framing
~~~~~~~~~~~~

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

While ``tvalid`` is low, ``tdata``, ``tuser`` and ``tlast`` are zero.
``tready`` is ignored because the stream has no backpressure.

Pipeline
~~~~~~~~

The stages are input register and scale selection, the 12 x 16 products,
rounding, saturation with masking, and the output register.

Verification notes
~~~~~~~~~~~~~~~~~~

A scratch testbench compared 3,000 random cycles at P = 8 with the formula
above, including full-scale symbols, manual and carrier scales, zeroed
beats and random framing, and found no mismatch. The checker
``osd_demapper_sva`` asserts the framing (``first`` opens a burst exactly
once, ``tlast`` only with ``tvalid``, idle sideband zero), the latency, and
that first and last input beats carry a payload symbol.
