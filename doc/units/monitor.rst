7.10 osd_monitor
----------------

The monitor measures each received burst at the end of the main path and
fills its report. It keeps two handover records, because a burst's window
ends on the demapper bus about 47 cycles after its handover, and the next
burst's handover can come first.

The error power is taken on a fixed subset of eight lanes per polarization
(every lane at P = 8) for payload symbols outside zeroed stretches. Each
symbol is compared with its DP-QPSK decision at +/-362 (1/sqrt(2) in the
symbol format), and the squared errors pass a four-cycle adder tree into a
48-bit accumulator with a symbol count. Events (slips, re-seeds, frame-sync
result) are counted from the end of the previous window, because the carrier
and the tap update act on a burst before its first cycle reaches the monitor
and never after its last.

At the window end the monitor computes EVM squared in U0.32 as
``sum * 2^14 / count`` with a restoring divider (one bit per cycle), takes a
bitwise square root for the EVM (U0.16) and log2 by repeated squaring (eight
fractional bits) for the SNR, ``(32 - log2 q) * 3.0103`` dB in Q8.8. It then
fills the report and, when the burst ended in lock, writes the ONU context
back. The whole sequence takes about 65 cycles, well inside the 80 cycles
between two window ends at legal spacing.

The finishing sequence is listed in the following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Adder tree drain after the window end
     - 4
   * - Load, range check and 32 quotient bits
     - 34
   * - Square root
     - 16
   * - Logarithm
     - 8
   * - Report fill, then write-back
     - 1 + 1

DGD from the taps and the capture buffer are not built. The report's
``dgd`` field is zero.
