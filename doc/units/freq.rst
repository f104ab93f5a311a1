7.5 osd_freq
------------

The unit estimates the carrier frequency of each burst from the equalizer
output over window cycles 1 to 8 and derotates the equalizer output with an
NCO shared by both polarizations. The derotated symbols (``out``) and the
phase and frequency that were removed (``rot``) leave exactly 5 cycles
(``LAT_NCO``) after ``eq``, with the sideband.

Estimate
~~~~~~~~

For QPSK the fourth power w = z^4 removes the modulation, and the lag-L
product w[m] conj(w[m - L]) of the symbol stream turns at 4 L f turns for a
frequency of f turns per symbol. The unit sums these products over both
polarizations and all symbols m of window cycles 1 to 8 for L = 1, 2, 4, 8
and 16. Symbol m - L may lie in the previous cycle (window cycle 0 for the
first lanes of cycle 1). Lag 1 is unambiguous for |f| < 1/8 (3.2 GHz at
P = 64).

Each lag's angle a_L (turns, in [-0.5, 0.5)) is unwrapped against the
prediction from the previous lag, twice its unwrapped angle. Because that
prediction differs from 2 a_L by whole turns only, all steps are found in
parallel as k_L = round(2 a_L - a_2L), and

  u_16 = a_16 + 8 k_1 + 4 k_2 + 2 k_4 + k_8,    f = u_16 / 64.

With the angle at 16 fractional bits, u_16 is directly the frequency code
(LSB 2^-22), saturated to the FREQ range.

The fixed-point chain is listed in the following table.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - z^2
     - (re^2 - im^2) / 2^8 and 2 re im / 2^8, clipped to 16 bits
       (nominal magnitude 2^10)
   * - z^4
     - same step on z^2 (nominal magnitude 2^12, clipped at eight times that)
   * - lag product
     - each 16 x 16 product / 2^12 (floor), summed per lane over both
       polarizations
   * - sums
     - 32 bits per lag and part, accumulated over cycles 1 to 8
   * - angle
     - CORDIC on the sums / 2^4, 30-bit x and y, angle in 2^-16 turns,
       iterations 0 to 5 for the unwrap steps and 0 to 8 for lag 16

The angle of lag 16 is within 0.0039 rad of exact, which is 250 kHz of
frequency. Lanes past P are zero in the 64-input adder tree, so P = 8 has
the same timeline.

Timeline
~~~~~~~~

Counting from the cycle in which window cycle 8 is on ``eq`` (call it
c8), the estimate moves as shown in the following table. Stages hold one
multiplier or at most two adder levels.

.. list-table::
   :header-rows: 1

   * - Register at
     - Content
   * - c8 + 1 to c8 + 4
     - z products, z^2, z^2 products, z^4
   * - c8 + 5, c8 + 6
     - lag products, lane terms of both polarizations
   * - c8 + 7 to c8 + 9
     - adder tree (64, 16, 4, 1)
   * - c8 + 10
     - accumulator closed
   * - c8 + 11 to c8 + 13
     - pre-rotation and CORDIC iterations 0 to 4, every lag
   * - c8 + 14
     - coarse angles (iteration 5), lag 16 to iteration 6
   * - c8 + 15
     - unwrap steps, lag 16 to iteration 8
   * - c8 + 16
     - frequency register holds the estimate

Window cycle 24 is on ``eq`` at c8 + 16, so it is the first cycle derotated
with the estimate, and ``rot.step_valid`` is set from that cycle to the end
of the window. This meets ``T_NCO_VALID`` with no margin. The checker
``osd_freq_sva`` asserts it on every window.

Frequency register
~~~~~~~~~~~~~~~~~~

The frequency register has 16 bits below the FREQ LSB. It is written, in
order of priority, as follows:

* When window cycle 0 is on ``eq``, it takes the prior latched at the last
  handover, and that cycle already runs at the prior. The prior is
  ``hov.acq.freq_prior`` when ``freq_prior_enable`` is set and
  ``hov.acq.freq_prior_valid`` is high, and zero otherwise.
* When the estimate is ready, it is replaced by the estimate, and
  ``evt.frq_valid`` pulses one cycle later. The estimate carries the burst
  epoch (``sb.epoch`` of window cycle 0) of its window and is dropped if a
  later window has begun.
* After the estimate, ``ffb.delta / 2^freq_track_shift`` is added for every
  ``ffb.valid`` when ``freq_track_enable`` is set and ``ffb.epoch`` equals
  the epoch of the latest active ``eq`` cycle. Feedback from an earlier
  burst or from before a re-seed is therefore dropped. The sum saturates.

``evt.frq_value`` follows the register one cycle late.

NCO
~~~

Lane k of a cycle is derotated by z exp(-j 2 pi (phi + k f)), where phi is
the phase of lane 0. The accumulator has 24 fractional bits and f is taken
at 2^-24 turns (the register truncated). Each cycle phi advances by P f, and
it restarts at zero with window cycle 0, so phase is continuous across lanes
and cycles within a window. ``rot.phase`` is phi truncated to 16 bits and
``rot.freq`` is f truncated to the FREQ format.

Lane phases are formed as a group phase (lanes 8g to 8g + 7) plus a lane
step b f for b = 0 to 7, both with one adder per multiple. The top two of
the ten phase bits used select a quarter turn, which is removed by swapping
and negating the symbol. The other eight address a quarter-wave table of
round(2048 sin(2 pi (i + 0.5) / 1024)), so truncating the phase acts as
rounding. The table is generated by ``osd_freq_sin_rom_gen.py``. The
products are summed, rounded half up and saturated to the symbol format.
The stages are lane steps, lane phases, quadrant and table, products, and
output register.

Unwrap failure rate
~~~~~~~~~~~~~~~~~~~

A design-review case expected the lag-by-lag unwrapping to fail too often at
7 dB unless the seed contains the matched filter. This was checked with a
scratch NumPy model of the estimate at P = 64: matched-filtered QPSK symbols
on both polarizations (one sample per symbol, unit energy, complex Gaussian
noise of variance 10^(-Es/N0 / 10), random phase per polarization), 512
symbols of window cycles 1 to 8 plus the 16 symbols before them, angles in
floating point. It was run with floating-point fourth powers and with the
fixed-point chain above. A failure is an error above Rs / 128 (200 MHz),
which is what a wrong unwrap step gives. The results are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Offset
     - Trials
     - Failures
     - RMS error of the rest
   * - 7 dB
     - uniform in +/-2 GHz
     - 200,000 per model
     - 0 (floating point), 0 (fixed point)
     - 9.9 MHz, 9.2 MHz
   * - 7 dB
     - +2 GHz and -2 GHz
     - 50,000 each per model
     - 0
     - 9.9 MHz, 9.2 MHz
   * - 4 dB
     - uniform in +/-2 GHz
     - 40,000 per model
     - 16.6 % (floating point), 8.0 % (fixed point)
     - 40 MHz, 33 MHz

At 7 dB no failure was seen in 300,000 trials per model, so the rate is
below about 1e-5 (95 % confidence). The margin is about 3 dB, and the
clipping of the fixed-point fourth powers helps at low SNR. The model holds
no residual ISI, DGD crosstalk or timing error, which the seed leaves in the
real equalizer output, so it bounds the rate from below. A scratch RTL
testbench at P = 64 and 7 dB (24 bursts, offsets at 0, +/-1.99 and
+/-2 GHz and random) gave no failure and an RMS error of 8.5 MHz.
