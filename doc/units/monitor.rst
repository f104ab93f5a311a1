7.10 osd_monitor
----------------

The monitor measures each received burst at the end of the main path and
fills its report. It keeps two handover records, because a burst's window
ends on the demapper bus about 47 cycles after its handover, and the next
burst's handover can come first. Its submodules are the DGD engine
(``osd_monitor_dgd``) and the capture buffer (``osd_monitor_capture``). It
talks to the register file through ``osd_monitor_if``, which carries the
full-width acquisition frequency, the capture settings and state, and the
capture read port.

7.10.1 EVM and SNR
~~~~~~~~~~~~~~~~~~

The error power is taken on a fixed subset of eight lanes per polarization,
positions s = g P / 8 (g = 0 to 7, every lane at P = 8), for payload symbols
outside zeroed stretches. Each dimension y of a symbol (real and imaginary
part, symbol format 1.0 = 512) is compared with its decision d, which is
chosen per dimension as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Decision d
   * - DP-QPSK burst, any payload symbol
     - 362 sign(y)
   * - DP-16QAM burst, pilot
     - 362 sign(y)
   * - DP-16QAM burst, data symbol
     - 486 sign(y) when abs(y) >= 324, else 162 sign(y)

Here sign(0) is +1, and a burst is DP-16QAM when ``dem.sb.fmt`` is 1. The
levels 162, 362 and 486 are 1/sqrt(10), 1/sqrt(2) and 3/sqrt(10) in the
symbol format, rounded. A value exactly on a threshold (y = 0, or
abs(y) = 324) gives the same squared error for both candidates, so the tie
rule does not change the result.

The errors e = y - d are exact in 13 bits and their squares in 26 bits. The
squared errors of the 32 dimensions pass an adder tree of five levels,
registered every two levels, into a 48-bit accumulator, and a 24-bit counter
counts the measured symbols. Events (slips, re-seeds, frame-sync result) are
counted from the end of the previous window, because the carrier and the tap
update act on a burst before its first cycle reaches the monitor and never
after its last.

A squared error code is the squared error in units of 2^-18. At the window
end the monitor therefore forms EVM squared in U0.32 as
q = floor(sum 2^14 / n) with a restoring divider of two bits per cycle, and
q saturates to 2^32 - 1 when the EVM is 1.0 or more. The reported values
are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Method
   * - ``evm``
     - floor(sqrt(q)), U0.16
     - bitwise square root, two bits per cycle
   * - ``snr``
     - floor((8192 - l) 771 / 256), Q8.8 dB, clipped to 0x7FFF
     - l is log2(q) in Q8.8, by repeated squaring of a 16-bit mantissa
       (one fractional bit per cycle, each truncated), and 771 is
       10 log10(2) in Q8.8

A burst with n = 0 reports ``evm`` 0xFFFF and ``snr`` 0, and q = 0 gives
``snr`` 0x7FFF. The monitor then fills the report once the DGD engine has
finished the burst's run (at the shortest spacing the next burst's run may
already have started) or is idle, and, when the burst ended in lock, writes
the ONU context back. The whole sequence from the window end to the fill
takes about 34 cycles, which is less than the shortest window.

7.10.2 Frequency
~~~~~~~~~~~~~~~~

The NCO frequency is latched one cycle after every ``evt.frq_valid``,
because ``evt.frq_value`` follows the NCO register one cycle late. The
estimate of a
window is applied near its cycle 0 on the demapper bus, and the next window's
estimate comes at least 30 cycles after this window's end, so the value held
at the window end is the burst's acquisition frequency (zero when no pulse
came). The tracked frequency is taken ``LAT_NCO + LAT_CARRIER`` cycles before
the window's last cycle reaches the monitor, while the NCO still works on
this window.

7.10.3 DGD engine
~~~~~~~~~~~~~~~~~

The engine copies the tap bus when the demapper bus carries window cycle
W - 40, which is the cycle in which window cycle W - 2 enters the equalizer
(``LAT_MIMO + LAT_NCO + LAT_CARRIER`` = 38 cycles earlier). At legal spacing
the next burst's trial seed is loaded at least 6 cycles later. The engine
then works alone for 69 cycles, well inside the 76 cycles between legal
starts. A start while it is busy is ignored, which only happens at illegal
spacing, and the later burst then reports the earlier burst's value.

The steps are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Operation
   * - Responses
     - 9
     - A_f and B_f by one tap per cycle, even and odd taps in separate
       accumulators of 20 bits, the twiddles as swaps, negations and
       +/-(1 +/- j)
   * - Mix
     - 2
     - 256 times the even sum plus 181 times the odd sum (1/sqrt(2) as
       181/256), as shifts and adds
   * - Normalize
     - 2
     - common leading-one detection over all 16 parts, then a shift so every
       part lies in +/-2^13
   * - Products
     - 10
     - eight complex products on four 16 x 16 multipliers (a h, d e, b g,
       c f into the trace, a d, b c into det A, e h, f g into det B), one
       per cycle, then combine and accumulate in 32 bits
   * - Magnitudes
     - 15
     - shared vectoring CORDIC, three runs of eight iterations (two per
       cycle) for abs(det A), abs(det B) and abs(t)
   * - Roots
     - 9
     - two bitwise square roots (two bits per cycle) of the determinant
       magnitudes
   * - Ratio
     - 3
     - R = 2 sqrt(abs(det A)) sqrt(abs(det B)) on one multiplier, R and
       abs(t) normalized together to 15 bits, (R - abs(t)) (R + abs(t))
   * - Sine
     - 9
     - bitwise square root, y = sqrt(R^2 - abs(t)^2)
   * - Angle
     - 9
     - same CORDIC, sixteen iterations, alpha = atan2(y, abs(t)) with a
       quarter turn at 2^16
   * - Result
     - 1
     - ``dgd`` = round(alpha / 16), limited to 4096

The frequencies +/-1/4 of the symbol rate keep both responses in the flat
part of the spectrum. A response near half the symbol rate falls in the
roll-off, where the equalizer is trained on little signal power, and the DGD
it gives is too small. The 181/256 scaling of the odd taps is 1.1e-4 below
1/sqrt(2), which moves the DGD by far less than one LSB.

The three magnitude runs share the CORDIC gain of eight iterations, and
sqrt(K abs(det A)) sqrt(K abs(det B)) has the same gain K as K abs(t), so no
gain correction is needed.

7.10.4 Capture buffer
~~~~~~~~~~~~~~~~~~~~~

The buffer is an ``osd_ram_1r1w`` of 1,024 / P rows of 2P x 24 bits (16 x
3,072 at P = 64, 128 x 384 at P = 8). A row is written, one cycle after it is
seen, for every demapper-bus cycle from the one flagged ``beat_first`` through
the one flagged ``beat_last`` or the window's last cycle, which are exactly
the cycles that leave as LLR beats. The state machine of the interface
specification (10.5) runs in the monitor, and the burst is identified at its
report by its report slot. A read request from the register file addresses
the row in its first cycle, the lane and polarization are selected from the
RAM output in the second, and the word is registered for the third. Reads
are only sent in state FILLED, when no row is written, so the RAM needs no
forwarding.
