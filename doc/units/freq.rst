7.5 osd_freq
------------

The unit estimates the carrier frequency of each burst from the equalizer
output over window cycles ``T_FRQ_FIRST`` = 1 to ``T_FRQ_LAST`` = 7 and
derotates the equalizer output with an NCO shared by both polarizations. The
derotated symbols (``out``) and the phase and frequency that were removed
(``rot``) leave exactly 5 cycles (``LAT_NCO``) after ``eq``, with the
sideband. Trial cycles (``sb.trial`` set) stop here. They leave with
``out.valid`` low and take no part in the estimate or the frequency
register.

7.5.1 Estimate
~~~~~~~~~~~~~~

For QPSK the fourth power w = z^4 removes the modulation, and the lag-m
product w[n] conj(w[n - m]) turns at g m turns for g = 4 f, with f the
frequency in turns per symbol. The unit sums these products over both
polarizations and all symbols n of window cycles ``T_FRQ_FIRST`` to
``T_FRQ_LAST``, for the lags m_k of the lag set (K lags, at most 8). The
symbols n - m_k reach back into earlier cycles of the stream, two cycles for
the longest lags at P = 8, so window cycle ``T_FRQ_FIRST`` pairs with the
cycles before it. Only valid cycles that are not trial cycles enter this
history. The sums R_k are samples of the fourth-power autocorrelation. The
estimate is the g that maximizes the lag-windowed periodogram

  J(g) = sum over k of w_k Re(R_k exp(-j 2 pi g m_k)),

over |g| <= I_C / G_C = 0.3125 (f within +/-2 GHz at P = 64), and f = g / 4.
Every lag votes on every candidate, so a single noisy lag cannot move the
estimate by a whole turn.

The maximum is found in two steps. The coarse step evaluates J on the grid
g_i = i / G_C for |i| <= I_C and picks the largest. The twiddles of that grid
are constants. The fine step derotates every R_k by exp(-j 2 pi i m_k / G_C)
of the coarse peak i and evaluates J again on the grid j / G_F for
|j| <= J_F around it, again with constant twiddles. The estimate is
g = i / G_C + j / G_F of the fine peak, so it reaches
+/-(I_C / G_C + J_F / G_F) = +/-0.3203. In both steps ties go to the lower
index (the more negative i or j). The lag set, the weights w_k
and the grids are chosen with the reference model, and the table below
holds the values in force.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - lag set m_k
     - 1, 4, 7, 10, 12, 14, 15, 16
   * - weights w_k
     - 1 for every lag
   * - coarse grid G_C, I_C
     - 64, 20
   * - fine grid G_F, J_F
     - 512, 4
   * - window cycles
     - ``T_FRQ_FIRST`` = 1 to ``T_FRQ_LAST`` = 7

The parameters are constants of ``osd_freq_pkg``, and every twiddle table is
computed from them at elaboration. G_C must be a multiple of 4. The weights
are scaled so that the largest is 1 before they enter the twiddles.

7.5.2 Fixed-point chain
~~~~~~~~~~~~~~~~~~~~~~~

The estimate is bit-exact to the chain below. Here floor(x / 2^s) is an
arithmetic right shift, clip16 saturates to [-32768, 32767], and round
rounds to nearest with ties away from zero. P is the lanes per cycle and
C = ``T_FRQ_LAST`` - ``T_FRQ_FIRST`` + 1.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
     - Width
     - Scale and bound
   * - symbol z
     - equalizer output
     - 12
     - 1.0 = 512
   * - z^2
     - re = clip16(floor((a^2 - b^2) / 2^8)), im = clip16(floor(a b / 2^7))
       for z = a + jb
     - 16
     - abs(z) = 1 gives 1024
   * - w = z^4
     - the same rule applied to z^2
     - 16
     - abs(z) = 1 gives 4096
   * - lane term
     - for v = w[n - m_k]: Re = floor(w_re v_re / 2^12) +
       floor(w_im v_im / 2^12), Im = floor(w_im v_re / 2^12) -
       floor(w_re v_im / 2^12), summed over both polarizations
     - 22
     - at most 2^20 in magnitude
   * - lag sum R_k
     - lane terms summed over the P lanes and the C window cycles
     - 32
     - at most 2^20 P C
   * - search input r_k
     - floor(R_k / 2^s) with one shift s for all lags, s = max(0, b - 13),
       where b is the highest bit set in the OR of all 2K components of the
       R_k, each taken as x for x >= 0 and -x - 1 for x < 0
     - 16
     - components within +/-2^14, the largest at 2^13 or more when s > 0
   * - coarse twiddle magnitude
     - c_kn = round(2^12 w_k cos(2 pi n / G_C)), n = 0 to G_C / 4
     - 14
     - 1.0 = 4096
   * - coarse product
     - q = floor(x c_kn / 2^10) for x = Re r_k or Im r_k
     - 18
     - 2 fraction bits of r
   * - coarse value J(i)
     - sum over k of s_c q(Re r_k, c_kn) + s_s q(Im r_k, c_kn'), where
       cos(2 pi a / G_C) = s_c c_kn / 2^12 and sin(2 pi a / G_C) =
       s_s c_kn' / 2^12 for a = i m_k mod G_C, and the sign is applied
       after the truncation
     - 21
     - below 2^20 in magnitude
   * - derotation twiddle
     - c = round(2^12 cos(2 pi a / G_C)), s = round(2^12 sin(2 pi a / G_C)),
       a = i m_k mod G_C of the coarse peak
     - 14
     - 1.0 = 4096
   * - derotated input r'_k
     - Re = floor((Re r c + Im r s) / 2^12),
       Im = floor((Im r c - Re r s) / 2^12)
     - 16
     - below 2^15 in magnitude
   * - fine twiddles
     - C_kj = round(2^12 w_k cos(2 pi j m_k / G_F)),
       S_kj = round(2^12 w_k sin(2 pi j m_k / G_F)), j = 0 to J_F
     - 14
     - 1.0 = 4096
   * - fine value J(j)
     - sum over k of floor(Re r'_k C_k|j| / 2^10) +
       sign(j) floor(Im r'_k S_k|j| / 2^10)
     - 21
     - below 2^20 in magnitude
   * - estimate
     - round(2^20 g) for g of the fine peak, saturated to 20 bits
     - 20
     - FREQ format, LSB 2^-22 turns per symbol

The lane terms cannot overflow the 32-bit sums at full-scale input, because
a sum is at most 2^20 P C (below 2^29 at P = 64). The common shift keeps the
ratios of the lag sums and brings them to 13 or 14 bits whatever the burst
power, so the rounding of r_k stays far below the noise of the sums at 7 dB,
and the bound of r_k keeps the derotated inputs within 16 bits. The fourth
powers saturate only above eight times their nominal size.

Because every weight is 1, the derotation twiddles c and s equal the coarse
twiddle magnitudes with the sign of cos and sin. Re r c, Im r s, Im r c and
Re r s are therefore full coarse products, and the derotation only adds two
of them for each component. Elaboration stops with an error if the weights
are made unequal, because the derotation would then need products of its
own.

7.5.3 Pipeline
~~~~~~~~~~~~~~

The search is a fixed pipeline. The table gives, for each register, the
cycle counted from the one in which window cycle ``T_FRQ_LAST`` is on
``eq``. Every stage holds one multiplier level, or at most two adder or
comparator levels. A sum of four terms with their signs is one carry-save
level and one adder.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Register
   * - 1
     - symbol squares
   * - 2
     - z^2
   * - 3
     - squares of z^2
   * - 4
     - z^4 and the history of the longest lag
   * - 5
     - lag products
   * - 6
     - lane terms, both polarizations
   * - 7 to 9
     - lane tree, 64 lanes to one in three stages
   * - 10
     - lag sums R_k
   * - 11
     - normalized lag sums r_k, held until the next window
   * - 12
     - full coarse products of r_k with the twiddle magnitudes, held
   * - 13
     - coarse partial sums over four lags, positions i = 0 to 10
   * - 14
     - larger of J(i) and J(-i) for i = 0 to 10, partial sums for
       i = 11 to 20
   * - 15
     - running coarse peak over i = 0 to 10, larger of J(i) and J(-i) for
       i = 11 to 20
   * - 16
     - coarse peak and its index
   * - 17
     - derotated inputs r'_k, from the coarse products of the peak
   * - 18
     - fine products
   * - 19
     - fine partial sums over four lags, for j >= 0
   * - 20
     - J(j) for the 2 J_F + 1 candidates and their estimates
   * - 21
     - frequency register, loaded with the estimate of the fine peak

Stages 1 to 6 form the lane module ``osd_freq_lane``, one instance per lane,
which reads the fourth powers of the other lanes and of the history for its
lagged products.

The coarse grid is evaluated by one set of 11 slots, each of which takes a
position i and yields J(i) and J(-i) from the same sums. Slot s takes
position s in cycle 13 and s + 11 in cycle 14. J(i) - J(-i) = 2 S(i), so a
slot keeps J(i) only when the sine sum S(i) is positive. The slots and the
running peak are then compared in pairs, where an equal value goes to the
lower index. The fine grid is evaluated whole in one cycle.

The window closes 21 cycles before ``T_NCO_VALID``, and this chain uses all
21. Two groups fit only because the derotation takes no multiplier stage of
its own. Each further group would cost one cycle, so 11 positions (22
candidates) per cycle is the smallest parallelism that keeps
``T_NCO_VALID`` = 28, and the fine grid has no cycle left to be spread over.
A scan of one position per cycle would move the NCO-valid cycle to 47,
past the preamble.

The last lag product is 16 stages ahead of the frequency register, and the
estimate is in the register 21 cycles after window cycle ``T_FRQ_LAST`` is
on ``eq``. With ``T_FRQ_LAST`` = 7 that is window cycle ``T_NCO_VALID`` =
28, which is the first cycle derotated at the estimate. A shorter window
would hold the estimate back so that it is still applied at
``T_NCO_VALID``. Carrier recovery takes its quadrant and noise estimates
over window cycles 28 and 29, so they still lie in the preamble and reach
the first payload beat.

7.5.4 Frequency register
~~~~~~~~~~~~~~~~~~~~~~~~

The frequency register has 16 bits below the FREQ LSB. It is written, in
order of priority, as follows:

* When window cycle 0 is on ``eq``, it takes the prior latched at the last
  handover, and that cycle already runs at the prior. The prior is
  ``hov.acq.freq_prior`` when ``freq_prior_enable`` is set and
  ``hov.acq.freq_prior_valid`` is high, and zero otherwise.
* When window cycle ``T_NCO_VALID`` - 1 is on ``eq``, it is replaced by the
  estimate, and ``evt.frq_valid`` pulses one cycle later. The estimate
  carries the burst epoch (``sb.epoch`` of window cycle 0) of its window and
  is dropped if a later window has begun.
* After the estimate, ``ffb.delta / 2^freq_track_shift`` is added for every
  ``ffb.valid`` when ``freq_track_enable`` is set and ``ffb.epoch`` equals
  the epoch of the latest active ``eq`` cycle. Feedback from an earlier
  burst or from before a re-seed is therefore dropped. The sum saturates.

``evt.frq_value`` follows the register one cycle late. ``rot.step_valid``
is low on window cycles 0 to ``T_NCO_VALID`` - 1 and high from window cycle
``T_NCO_VALID`` on.

7.5.5 NCO
~~~~~~~~~

Lane k of a cycle is derotated by z exp(-j 2 pi (phi + k f)), where phi is
the phase of lane 0. The accumulator has 24 fractional bits and f is taken
at 2^-24 turns (the register truncated). Each valid cycle phi advances by
P f, and it restarts at zero with window cycle 0, so phase is continuous
across lanes and cycles within a window. ``rot.phase`` is phi truncated to
16 bits and ``rot.freq`` is f truncated to the FREQ format.

Lane phases are formed as a group phase (lanes 8g to 8g + 7) plus a lane
step b f for b = 0 to 7, both with one adder per multiple. The top two of
the ten phase bits used select a quarter turn, which is removed by swapping
and negating the symbol. The other eight address a quarter-wave table of
round(2048 sin(2 pi (i + 0.5) / 1024)), so truncating the phase acts as
rounding. The table is generated by ``osd_freq_sin_rom_gen.py``. The
products are summed, rounded half up and saturated to the symbol format.
The stages are lane steps, lane phases, quadrant and table, products, and
output register. The last three form the lane module ``osd_freq_nco_lane``,
one instance per lane.
