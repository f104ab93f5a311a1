7.7 Tap update
--------------

``osd_tap_update`` owns the 36 complex taps of the butterfly (4 filters of 9
taps) and the seed epoch. Every seed carries the inverse of first-order PMD
besides the Stokes matrix. Before a burst reaches the equalizer the unit
loads the two trial tap sets, one for each half symbol, and decides the
half-symbol shift from the replayed snapshot (4.1). It then builds the full
seeds of both halves from the Stokes estimate, and at the handover it loads
the one of the chosen half. Over the preamble it runs a delayed
block CMA on the equalizer output with a two-step schedule, and over the
payload a decision-directed LMS on the errors returned by carrier recovery.
On a DP-16QAM burst a radius-directed LMS carries the taps from the end of
the preamble until the decision-directed errors take over. Every gradient
is formed at the shift the equalizer applied to the burst.
It watches the taps for singularity and divergence and re-seeds from the
last healthy tap set, turned so that its DC response becomes that of the
newest confident payload Stokes estimate of the burst, matched in row order
and phase to the last healthy DC response.

Every tap write replaces the whole set. ``taps.load`` is high for one cycle
in the cycle in which a new set is first presented on ``taps.re``,
``taps.im`` and ``taps.epoch``, and the three hold their values otherwise.
The epoch advances by one at every seed load (each of the two trial loads,
the handover and a re-seed) and never at a gradient step.

7.7.1 Ports
~~~~~~~~~~~

The unit's ports and the signals it uses are listed in the following table.
Signals of an interface that are not listed are ignored.

.. list-table::
   :header-rows: 1

   * - Port
     - Signals used
     - Use
   * - ``cfg`` (unit)
     - ``precomp``, ``cma_fast_shift``, ``cma_fast_cycles``,
       ``cma_shift``, ``dd_shift``, ``dd_enable``, ``reseed_enable``,
       ``singular_min``, ``diverge_max``, ``rde_shift``, ``dd16_shift``,
       ``rde_cycles``
     - seed filter, steps, modes and limits, read every cycle
   * - ``hov`` (snk)
     - ``valid``, ``acq.a_re``, ``acq.a_im``, ``acq.b_re``, ``acq.b_im``,
       ``acq.confident``, ``acq.pmd_tau``, ``acq.pmd_p1``, ``acq.pmd_p2``,
       ``acq.pmd_p3``, ``acq.pmd_weak``, ``acq.pdl``, ``sb.epoch``, ``sb.fmt``
     - seed matrix and PMD of the burst, step scale, live epoch (7.7.6) and
       format
   * - ``in`` (snk, ``osd_samp_if #(P, SMP_W)``)
     - ``valid``, ``x_re``, ``x_im``, ``y_re``, ``y_im``, ``sb.active``,
       ``sb.first``, ``sb.trial``, ``sb.cycle``
     - equalizer input, kept for the gradient at the burst's shift
   * - ``eq`` (snk, ``osd_sym_if #(P, SYM_W)``)
     - ``valid``, lanes ``g * P / NG`` of ``x_*`` and ``y_*``,
       ``sb.active``, ``sb.trunc``, ``sb.last``, ``sb.cycle``,
       ``sb.epoch``, ``sb.trial``, ``sb.shift``
     - CMA source, trial replay and end of burst
   * - ``trial`` (tap)
     - all
     - rotation pair, trial start, full seed request, half-symbol decision
       out (7.7.2)
   * - ``err`` (snk)
     - all
     - decision-directed errors ``d - y`` at the equalizer output
   * - ``reseed`` (snk)
     - all but ``cycle``
     - payload Stokes estimates
   * - ``taps`` (src)
     - all
     - tap set, load strobe and epoch
   * - ``evt`` (tap)
     - ``tap_reseed``, ``tap_dd``
     - re-seed pulse and decision-directed mode

The gradient uses NG = min(P, 16) lanes per polarization, the lanes
``l = g * P / NG`` for g = 0 to NG - 1. The sizes that follow from P are given
in the following table.

.. list-table::
   :header-rows: 1

   * - P
     - NG
     - Lane step
     - Input samples kept per cycle and polarization
     - Sample RAM (osd_ram_1r1w)
   * - 64
     - 16
     - 4
     - 129 (samples -4 + s to 124 + s)
     - 64 words of 4128 bits
   * - 8
     - 8
     - 1
     - 23 (samples -4 + s to 18 + s)
     - 64 words of 736 bits

Here s is the shift of the burst (7.7.3).

7.7.2 Seeding and half-symbol trial
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every seed inverts first-order PMD as well as the polarization rotation.
With M the seed matrix, p = (s1, s2, s3) the principal state and tau the
DGD of the burst, the taps are the pre-compensation filtered by

``a[j] M + d[j] M (p . sigma)``,

where a and d are half the sum and half the difference of an advance and a
delay of tau / 2. The Pauli matrices follow the Stokes convention of the
Stokes estimator (s3 = 2 Im(conj(x) y)), so

``p . sigma = [[s1, s2 - j s3], [s2 + j s3, -s1]]``.

The reading of the clock lines at the shifted half (clock phase + T/2,
equalizer shift h) belongs to -Omega, and its seed is the same sum with d
negated. Each seed therefore comes as a pair, the plus seed for shift 0 and
the minus seed for shift h.

PMD filter table
^^^^^^^^^^^^^^^^

The filters come from the constant table ``osd_tap_pmd_table_pkg``, which
``osd_tap_pmd_table.py`` generates. The table has 129 entries, indexed by
i = min(``pmd_tau``, 128), or 0 when ``pmd_weak`` is set. Entry i belongs to
a delay of delta = i / 256 samples (tau / 2 at two samples per symbol), so
entry 128 is half a sample.

The delay filter g of entry i has five taps, j = -2 to 2, where a positive
j takes an older sample. It is the least-squares fit of exp(-j w delta) on
401 frequencies evenly spaced over 0 <= w <= 0.75 pi (the band of RRC 0.5 at
two samples per symbol), with the sum of the taps held at exactly 1. The
advance is g mirrored, so

``a[j] = (g[-j] + g[j]) / 2``, ``d[j] = (g[-j] - g[j]) / 2``.

The table holds a[0], a[1], a[2], d[1] and d[2], each rounded to 16 bits
with 1.0 = 16384. The other taps follow from a[-j] = a[j], d[-j] = -d[j]
and d[0] = 0. Entry 0 is a[0] = 16384 with every other value 0, which gives
the seed without PMD.

Rotation at the stored offset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The seed is centred on the local oscillator. At an offset f (turns per
symbol) its PMD filter leaves the rotation exp(j pi f Omega . sigma), which
is removed by right-multiplying every tap by

``R = exp(-j theta (p . sigma)) = cos(theta) I - j sin(theta) (p . sigma)``,
with theta = pi f tau.

Because (p . sigma)^2 = I, the product keeps the form of the seed. The plus
seed becomes a'[j] M + d'[j] M (p . sigma) and the minus seed, whose
Omega and rotation are both negated, a'[j] M - d'[j] M (p . sigma), with

``a' = cos(theta) a - j sin(theta) d``, ``d' = cos(theta) d - j sin(theta) a``.

One pair (c, s) per burst therefore serves the trial and full seeds of both
halves. It is computed from ``trial.offset`` and the table entry i of
``trial.pmd_tau`` when ``trial.prepare`` is pulsed (t0 + 128), in the steps
of the following table. All shifts floor, and theta stays below 0.2 rad, so
the series to theta^3 holds the Jones format.

.. list-table::
   :header-rows: 1

   * - Cycle after ``trial.prepare``
     - Step
   * - 1
     - u = floor(floor(``offset`` / 2^4) i / 2^7), f tau in 2^-19 turns
   * - 2
     - theta = floor(u 25736 / 2^15) in Q0.17 (25736 is pi in Q2.13)
   * - 3
     - q = floor(theta^2 / 2^17)
   * - 4
     - c = 16384 - floor(q / 2^4) and v = floor(q 10923 / 2^16)
       (10923 is 1/6 in U0.16)
   * - 5
     - w = floor(theta v / 2^17)
   * - 6
     - s = floor((theta - w) / 2^3)

c and s are in the Jones format and are held until the next
``trial.prepare``. Without ``trial.offset_valid``, or with ``pmd_weak``
(entry 0), the pair is c = 16384 and s = 0, which leaves every seed as it
was. The pair is copied for the burst when the handover buffer is chosen,
so its re-seeds keep it after the next burst's ``trial.prepare``. A job
without the PMD filter (no trial start for the burst, or ``pmd_weak``)
takes (16384, 0) whatever pair is held or copied, so a re-seed of a burst
whose seeds had no filter gets no rotation either. The floors make s
asymmetric by one LSB (2005 at +2 GHz and -2006 at -2 GHz for entry 128).

Filtered pre-compensation
^^^^^^^^^^^^^^^^^^^^^^^^^

The table taps are scaled by the pair when the job starts,

``ca[j] = floor(c a[j] / 2^14)``, ``cd[j] = floor(c d[j] / 2^14)``,
``sa[j] = floor(s a[j] / 2^14)``, ``sd[j] = floor(s d[j] / 2^14)``,

and are convolved with ``precomp`` (tap format) within the nine taps, with
taps of ``precomp`` outside 0 to 8 taken as zero. With the sums over j of
``ca[j] precomp[k - j]`` written CA[k], and likewise CD, SA and SD, tap
k = 0 to 8 of the rotated filter pair is

``A[k] = sat16(floor((CA[k] - j SD[k]) / 2^14))``,

``D[k] = sat16(floor((CD[k] - j SA[k]) / 2^14))``,

each part floored and saturated on its own, in the tap format. With c = 16384 and s = 0 this is the filter of the
table alone, and entry 0 then gives A = ``precomp`` and D = 0.

Seed engine
^^^^^^^^^^^

One engine builds every seed. A job takes a matrix M (Jones format), the
principal state p (1.0 = 16384), a table entry and one offset per filter
(7.7.6, zero for the trial and the handover). It first forms the 2 x 2
product

``K = sat16(floor(M (p . sigma) / 2^14))``

on the multipliers of the tap products, and then builds the taps one tap
index per cycle. Filter f = 2 r + c (0 xx, 1 xy, 2 yx, 3 yy) gets, per part
and with the complex products exact,

``F+[k] = sat24(floor((A[k] M[r][c] + D[k] K[r][c]) / 2^6))``,

``F-[k] = sat24(floor((A[k] M[r][c] - D[k] K[r][c]) / 2^6))``,

in the accumulator format (1.0 = 2^21). Both sets come from the same
products. They are written into two seed buffers, the plus buffer and the
minus buffer, where tap k of filter f lands at tap k + o_f and taps with no
source are zero. A tap load copies a whole buffer into the accumulators,
so the taps seen by the equalizer are ``floor(F / 2^8)``.

The job starting in cycle s runs as in the following table, with tap k in
the cycles given.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - s
     - M and p . sigma registered, table entry scaled by c and s
   * - s + 1
     - products of M (p . sigma)
   * - s + 2, s + 3
     - K summed, floored and saturated
   * - s + 1 + k
     - products of the scaled table taps and ``precomp``
   * - s + 2 + k, s + 3 + k
     - A[k] and D[k] summed in two stages of two adder levels, floored and
       saturated
   * - s + 4 + k
     - products A[k] M and D[k] K, 32 in all
   * - s + 5 + k
     - complex parts of both products
   * - s + 6 + k
     - F+[k] and F-[k] summed, floored, saturated and written into the
       buffers

The last tap is written in cycle s + 14, and a load from the buffers can be
presented on ``taps`` from s + 16. The engine holds 10 multipliers for the
scaled table taps, 36 for the filtered pre-compensation, 32 for the tap
products and 5 for the rotation pair (one per product step), all 16 x 16, and the 2 x 2 product
takes 24 of the 32 for one cycle. The rotation doubles the products of the
filtered pre-compensation rather than adding a stage, because every cycle
from ``trial.start`` to the trial loads is taken. The tap products have no
spare cycle either, since the 2 x 2 product and the nine taps fill them. A job is in progress from
its start s to its last write in s + 14. A trial, full-seed or handover
request starts a job in its own cycle and ends the job in progress, whose
buffers are then incomplete and not loaded. The loads of a job that has
completed (the trial's second load, the handover's) are made at their
cycles whatever job starts in between. Requests in the same cycle are taken
in the order trial, full seed, handover, and the others are dropped, which
legal burst spacing never causes. A re-seed request starts a job only when
no job is in progress and is dropped otherwise.

The jobs are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Job
     - Request
     - M
     - p and entry
     - Loads
   * - Trial
     - ``trial.start``
     - identity
     - ``trial.pmd_*``, pair of the last ``trial.prepare``
     - plus buffer 16 cycles after the request, minus buffer 18 cycles after
   * - Full seed
     - ``trial.seed_valid``
     - from ``trial.a``, ``trial.b``, ``trial.confident``
     - ``trial.pmd_*`` and the pair of the last ``trial.prepare``, entry 0
       and no rotation without a trial start
     - none, the handover loads it
   * - Handover
     - ``hov.valid`` without a full seed since the last handover load
     - from ``hov.acq``
     - ``hov.acq.pmd_*`` and the pair of the last ``trial.prepare``, entry 0
       and no rotation without a trial start
     - the chosen buffer 17 cycles after ``hov.valid``
   * - Re-seed
     - end of the match (7.7.6)
     - matched estimate
     - the burst's, as at its handover, and the pair copied at its buffer
       choice, (16384, 0) without a trial start
     - the turned set (7.7.6), or without a kept set the burst's buffer,
       16 cycles after the request

A burst takes the PMD filter of its table entry only when its trial has
started (``trial.start`` since the last handover load). Without a trial the
half of its clock phase is not checked, and the filter of the wrong reading
would double the DGD, so its seeds use entry 0.

With ``confident`` high the matrix is M = [[a, b], [-conj(b), conj(a)]],
and otherwise the identity (a = 1, b = 0). The negations are taken before
M is registered and saturate -32768 to 32767. With the trial's identity,
K = p . sigma and the trial taps are ``a[j] I + d[j] (p . sigma)`` and
``a[j] I - d[j] (p . sigma)`` convolved with the pre-compensation. They hold
no Stokes matrix, so the trial does not wait for the solver.

Tap loads
^^^^^^^^^

Every load advances the epoch by one. The loads of a burst are made in the
following order.

.. list-table::
   :header-rows: 1

   * - Load
     - Cycle of ``taps.load``
     - Buffer
   * - Trial, shift 0
     - ``trial.start`` + 16 (t0 + 152)
     - plus
   * - Trial, shift h
     - ``trial.start`` + 18 (t0 + 154)
     - minus
   * - Handover
     - ``hov.valid`` + 13 (t0 + 171 to t0 + 173), or ``hov.valid`` + 17
       when the handover requested the job
     - minus when the burst's decision is h, plus otherwise
   * - Re-seed
     - 34 cycles after the check result
     - the turned set, or the burst's buffer without a kept set

The full seed is built from t0 + 151, and its buffers are complete at
t0 + 165. The buffer is chosen ``HOV_SEED_LAT`` - 1 = 12 cycles after
``hov.valid`` (t0 + 170 at the earliest, one cycle after the decision) by
the rule of the equalizer (7.6), three cycles ahead of the window stage: the
minus buffer when a ``trial.decided`` with shift h came in that cycle or in
the 4 cycles before, so that it is still pending when window cycle 0 reaches
the window stage, and the plus buffer otherwise. Every ``trial.start`` and
every choice clears the decision, so a decision is never taken by a later
burst. A burst without a decision (trial off, skipped, or fewer than four
replay outputs) runs at shift 0 and takes the plus buffer. The half is kept
for the burst's re-seeds. Window cycle 0 reaches the equalizer input in the cycle of
the handover load (``hov.valid`` + 13), and the equalizer applies a load
from up to two cycles after its input cycle (7.6), so the whole window
runs on the burst's own seed. Every step from the previous burst that is
still in flight carries an older epoch and is dropped. A handover that has to
request its own job (no ``trial.seed_valid`` since the last handover load)
loads 4 cycles later, so window cycles 0 and 1 pass on the previous set and
their outputs, carrying its epoch, form no gradient.

A gradient step that meets a load in its cycle is dropped, and a step whose
epoch is older than the current one is never written.

Half-symbol decision
^^^^^^^^^^^^^^^^^^^^

The decision is formed from the four replay outputs of the trial on
``eq``. A replay output is a cycle with ``eq.valid`` and ``eq.sb.trial``
high whose ``eq.sb.epoch`` is that of the trial load for its shift: the
shift 0 load for ``eq.sb.shift`` = 0 and the shift h load otherwise.

For every replay output the unit takes every lane l, with l >= 3 when
``eq.sb.cycle`` is even (snapshot 0) and l <= P - 5 when it is odd (snapshot
1). In symbol codes each lane gives the distance of the output power,
summed over both polarizations, from its nominal value,

``d = abs(x_re^2 + x_im^2 + y_re^2 + y_im^2 - 2^19)``.

A unitary matrix applied after the equalizer leaves this score unchanged,
which is why the trial taps need no Stokes matrix. The terms of outputs with
``eq.sb.shift`` = 0 are summed into D_0 and those with ``eq.sb.shift`` = h
into D_h. With the fourth replay output in cycle t, ``trial.decided`` is
high in cycle t + 7 with ``trial.shift`` = h when D_h < D_0 and 0
otherwise. At the fixed trial cycles this is t0 + 169 (``T_TRIAL_DECIDE``),
exactly 33 cycles after ``trial.start``. Fewer than four replay outputs give
no decision. The sums are exact, so ties give 0.

The seven cycles are used as in the following table. Each lane slot l keeps
the signed sum of its terms over the four outputs (shift h counted up,
shift 0 down), so the last output needs only the lane tree.

.. list-table::
   :header-rows: 1

   * - Cycle after the output
     - Content
   * - 1
     - squares of the lane parts
   * - 2
     - output power of both polarizations, lanes outside the snapshot set
       to 0
   * - 3
     - distance from 2^19 added into the lane slot
   * - 4 to 6
     - lane tree, two levels per stage (P = 64 uses all three)
   * - 7
     - sign of the sum gives the decision

7.7.3 Gradient
~~~~~~~~~~~~~~

The shift s of a burst is the one that the equalizer applies (7.6). The
unit repeats the equalizer's rule two cycles after ``in``, where the
equalizer has its window stage and the RAM word below is written. A
decision stays pending
from its ``trial.decided`` cycle for ``TRIAL_HOLD`` = 8 cycles. A cycle with
``in.valid``, ``sb.active`` and ``sb.first`` high and ``sb.trial`` low is
window cycle 0, which takes the pending shift (0 without one) for every
cycle of its window and ends the pending decision. A reset clears the
pending decision and sets the burst shift to 0.

The input samples of every active window cycle are truncated to 8 bits
(``floor(x / 16)``, 1.0 = 32) and written, two cycles after ``in``, into a
64-word RAM at the address ``sb.cycle mod 64``. A word holds samples
-4 + s to 2 l_max + 4 + s of its cycle for both polarizations, where s is
the shift of the burst, the negative ones from the previous bus cycle and
those past 2P - 1 from the next. Word index j therefore holds sample
j - 4 + s, and the gradient below reads x[2 l_g + 4 - k + s], the sample
that the equalizer multiplied with tap k for lane l_g.

Sources
^^^^^^^

A gradient is built from at most one source per cycle, and no source is
accepted before the first handover after reset. An equalizer source is a
cycle with ``eq.valid`` and ``eq.sb.active`` high, ``eq.sb.trunc`` low and
``eq.sb.epoch`` equal to the current epoch. An error source is a cycle with
``err.valid`` and ``dd_enable`` high and ``err.epoch`` equal to the current
epoch. In both cases the RAM word of the source's window cycle must have
been written since reset. Errors must arrive within 55 cycles of their
equalizer output, or their word has been overwritten.

The burst format F is taken from ``hov.sb.fmt`` (0 QPSK, 1 16QAM) and
applies from the burst's handover seed load, in the same cycle as its
epoch, until the next handover seed load. A trial load or a re-seed leaves
it unchanged, and reset sets it to QPSK. ``eq.sb.fmt`` is not read.

In each cycle the first row of the following table whose condition holds is
accepted. The window cycle n is ``err.cycle`` for an error source and
``eq.sb.cycle`` for an equalizer source.

.. list-table::
   :header-rows: 1

   * - Source
     - Condition
     - Error
     - ``shift``
     - L
   * - Decision-directed, QPSK
     - error source, F = 0
     - ``err``
     - ``dd_shift``
     - 10 - log2(NG)
   * - Decision-directed, 16QAM
     - error source, F = 1, n >= B + ``rde_cycles``
     - ``err``
     - ``dd16_shift``
     - 10 - log2(NG)
   * - CMA
     - equalizer source, n < 32 (``T_PAYLOAD``), or F = 0 with
       ``dd_enable`` low
     - CMA
     - ``cma_fast_shift`` for n < ``cma_fast_cycles``, else ``cma_shift``
     - 9 - log2(NG)
   * - Radius-directed
     - equalizer source, F = 1, n >= 32, and no error source accepted since
       the burst's last handover or re-seed load
     - radius-directed
     - ``rde_shift``
     - 9 - log2(NG)

Only the first and third rows can apply to a QPSK burst. A 16QAM burst
runs CMA over its preamble and switches to the radius-directed error at
window cycle 32. The bound B is 32 from the handover seed load, so errors of
window cycles below 32 + ``rde_cycles`` are refused. The first error source
accepted stops the radius-directed source. At the top level ``err`` trails
``eq`` by 26 cycles (NCO 5 and carrier recovery 21), so the radius-directed
source covers window cycles 32 to 57 + ``rde_cycles``, of which the last two
are dropped by the first error sources (Pipeline below). With ``dd_enable``
low no error source is accepted and the radius-directed source runs to the
end of the burst.

A re-seed load restarts this hand-off. Let c_r be the window cycle
``eq.sb.cycle`` of the last equalizer output of the burst with ``eq.valid``
and ``eq.sb.active`` high and ``eq.sb.trial`` low, seen up to and including
the cycle in which ``taps.load`` shows the re-seed. From that cycle on the
stop is cleared and B = max(32, c_r), so radius-directed sources of the new
epoch are accepted again and 16QAM errors only from window cycle
B + ``rde_cycles``. The sum and the compare use CYC_W + 1 bits and do not
wrap. The first error source accepted after the load sets the stop again.
The radius-directed error bridges every re-seed because a re-seed without a
kept tap set lacks the shape that the healthy taps had taken against DGD
(7.7.9), and
16QAM decisions taken on such taps are largely wrong at low SNR. On a QPSK
burst a re-seed changes no source condition.

Step scale
^^^^^^^^^^

Every error is scaled by the burst's PDL estimate, so that PDL does not raise
the largest mode gain of a loop (7.7.4). The estimate is taken with
``hov.valid``, and from the handover seed load on the unit uses the index

``k = min(max(floor((hov.acq.pdl + 16) / 32), 0), 32)``,

which is the estimate (signed Q8.8 dB) rounded to 1/8 dB and limited to 0 to
4 dB, and the scale

``s = round(128 (1 + 10^(-k / 80)))``,

in U1.8 (256 = 1.0). This is 1 / (1 + r) for the degree of polarization r
that the estimate stands for, because the strong principal state carries
1 + r times the mean power. Examples are s = 256 at 0 dB, 230 at 1 dB, 209
at 2 dB, 192 at 3 dB and 179 at 4 dB. The scale holds from the handover seed
load until the next one. A trial load or a re-seed leaves it, and reset sets
it to 256. The estimate is used whatever ``hov.acq.confident`` says, because
a degenerate preamble reads a high PDL, which only slows the loops.

The scale sigma of a source is s, except that a CMA source of window cycle
32 or later, which exists only on a DP-QPSK burst with ``dd_enable`` low,
takes ``sigma = s - floor(s / 4)``, three quarters of it. The CMA through
the payload at ``cma_shift`` = 7 needs that to keep its margin (7.7.4).

Errors
^^^^^^

The CMA and radius-directed errors of lane g are computed in integer codes
(y in the symbol format, 1.0 = 512, and abs(y)^2 = y_re^2 + y_im^2 with
1.0 = 2^18) as

``q = R2 - abs(y)^2``, ``r = floor(max(q, -2^19) / 16)``,
``y_s = floor(y * sigma / 64)``, ``e = floor(y_s * r / 2^16)``,

with y_s taken per component. At sigma = 256 this is
``e = floor(y * r / 2^14)``, the unscaled error.

For CMA the reference is R2 = 2^18, so the error is y (1 - abs(y)^2) with
1 - abs(y)^2 clamped at -2. For the radius-directed error R2 is the ring of
16QAM nearest to abs(y)^2, chosen as given in the following table.

.. list-table::
   :header-rows: 1

   * - abs(y)^2 (codes)
     - R2 (codes)
     - Ring
   * - below 157286
     - 52429
     - inner, 0.2
   * - 157286 to 367001
     - 262144
     - middle, 1.0
   * - 367002 and above
     - 471859
     - outer, 1.8

The thresholds are round(0.6 x 2^18) and round(1.4 x 2^18), and the rings
round(0.2 x 2^18) and round(1.8 x 2^18). QPSK symbols lie on the middle
ring, where the radius-directed error equals the CMA error. Preamble
symbols that the placement of the burst leaves in the first payload cycles,
and the pilots, therefore need no special case. The clamp can only act on the
outer ring, above abs(y)^2 = 996147. The radius term r lies between -2^15
and 2^14 for CMA and between -2^15 and 6553 for the radius-directed error.
Either error lies between -4096 and 4096, so it has 14 bits and needs no
saturation.

For decision-directed sources ``e = floor(err * s / 256)`` per component,
where ``err`` is d - y in the symbol format with d the nearest QPSK or
16QAM point as carrier recovery decides (carrier recovery, section
7.8.10). Error lane g of ``err`` belongs to equalizer output lane g P / NG
of window cycle ``err.cycle`` for both polarizations, also where carrier
recovery delays one polarization by a symbol or exchanges the outputs, so it
meets the same RAM word as an equalizer source of that cycle.

Step
^^^^

The block sum of filter f = 2 a + b and tap k is

``S_f[k] = sum over g of e_a[g] * conj(x_b[2 l_g + 4 - k + s])``,

with e in symbol codes and x in 8-bit codes, real and imaginary parts
separately. The increment is

``D_f[k] = sat25(floor(S_f[k] * 2^(L - shift)))``,

with L and ``shift`` of the accepted source from the table above. Each tap
part is held in a 24-bit accumulator A (1.0 = 2^21), updated as
``A = sat24(A + D)``, and the tap is ``floor(A / 2^8)``. A seed sets A to
``sat24(floor((M * precomp)_part / 2^6))``. In real terms the step is

``h_f[k] += mu * mean over g of e_a[g] * conj(x_b[2 l_g + 4 - k + s])``,

with ``mu = 2^(2 - shift) sigma / 256`` for the CMA and radius-directed
sources and ``mu = 2^(3 - shift) s / 256`` for the decision-directed
sources, up to the floors of the scaled errors.

Averaging over the NG lanes makes the gain per cycle the same at every P.
An equalizer source accepted at the port in cycle t changes the taps in
cycle t + 7, and an error source in cycle t + 5. A step is written only if
its epoch still equals the current epoch then. A seed load in the same cycle
wins and the step is dropped.

Hand-offs and stale epochs
^^^^^^^^^^^^^^^^^^^^^^^^^^

Each accepted source carries its own kind, step and epoch down the
pipeline, so a change of source needs no flush. The hand-offs from CMA to
the radius-directed error and from there to decision-directed errors keep
the epoch, and every step already in flight is written in its turn. Steps
are dropped by the epoch rule alone, at the port and again at the write.
Every seed load (trial, handover or re-seed) advances the epoch. At that
load every step in flight is therefore dropped whatever its kind, and any
error or equalizer cycle formed on the older taps is refused at the port.
This covers the errors of the previous burst after a handover and the
errors of the same burst that were formed before a re-seed. The format is
changed only at the handover seed load, together with the epoch, so no
source is judged with the format of another burst. The radius-directed
stop and the bound B are reset at the handover seed load and set again at
every re-seed load.

Pipeline
^^^^^^^^

An equalizer source takes 7 cycles and an error source 5, the shortest that
the stage rule of the design allows, as the following table shows. An error
arrives ready, so its RAM word is read in the cycle of the port, it is
scaled in the next cycle and its products are formed in cycle 2. The two
kinds share the products, the
lane tree and the accumulator.

.. list-table::
   :header-rows: 1

   * - Cycle after the port
     - Equalizer source
     - Error source
   * - 0
     - (port)
     - (port), RAM read
   * - 1
     - squares of the equalizer lanes, y sigma
     - error times s, RAM word
   * - 2
     - R2 - abs(y)^2 clamped, with the ring chosen beside it, RAM read
     - products e conj(x), one per filter, tap, lane and part
   * - 3
     - CMA or radius-directed error y_s r, RAM word
     - lane tree, two levels
   * - 4
     - products e conj(x)
     - lane tree, two levels
   * - 5
     - lane tree, two levels
     - last level, step scaling, tap accumulator
   * - 6
     - lane tree, two levels
     -
   * - 7
     - last level, step scaling, tap accumulator
     -

An error source accepted in cycle t takes the RAM read and the products of
an equalizer source accepted in cycle t - 2, and that equalizer source is
dropped and writes no step. At legal burst spacing this happens only at the
hand-off from the radius-directed error to decision-directed errors of a
DP-16QAM burst, after the burst's handover or a re-seed, and it drops the
radius-directed sources of the two cycles before the first two error
sources taken. A DP-QPSK burst takes no equalizer source while error
sources of its own epoch arrive.

The last stage holds two adder levels, the last lane level and the
accumulator add, with the step's barrel shifter between them. The
saturation limits of the increment are looked up from the step one stage
earlier and compared with the
lane sum beside the accumulator add. An increment beyond the range of sat25
needs no value of its own, because it drives every 24-bit accumulator past
its limit in the same direction, so the accumulator is then set to that
limit. The result equals ``sat24(A + D)`` of the formula above in every
case.

In stage 2 abs(y)^2 is summed from the squares, and the three differences
R2 - abs(y)^2 and the ring and clamp compares are then formed side by side
on that sum, so the stage holds two adder levels and a multiplexer.

The error stages and the products of one gradient lane form the lane module
``osd_tap_grad_lane``, which is placed NG times (``g_lane[g]``) in
``osd_tap_grad``. Each instance takes lane g P / NG of y and of the error,
and positions 2 g P / NG to 2 g P / NG + 8 of each of the four sample rows of
the RAM word. The control pipelines, the lane tree, the saturation limits
and the step scaling stay in ``osd_tap_grad``.

The sample RAM is built of column banks of 576 bits (``osd_tap_regress_bank``)
and one narrower last bank. Each bank selects its own read address between
the error token of the port and the equalizer token of stage 2, because the
error token's request settles late in its cycle and one select would drive
the read address of every bank.

7.7.4 Loop gain, delay and tracking lag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a unit-power input (the AGC target) and an equalizer near its solution,
each error mode of the taps obeys the delayed first-order loop
``eps[n+1] = eps[n] - g eps[n-D] + w``, where w is the change of the ideal
taps per cycle, D is the loop delay and g = mu lambda. The loop is stable for
``g < 2 sin(pi / (2 (2D + 1)))``, its time constant is 1/g cycles, and a
constant rotation rate leaves the steady error ``w / g``, whatever D. The
margin of a loop is that limit over the g of its largest mode.

Mode gains
^^^^^^^^^^

The mode gain lambda is taken from the covariance R of the nine input
samples of a tap vector. The rotation between the rows and the output
radius act along the tap vector h itself, with the Rayleigh quotient
``h^H R h / h^H h`` = 1.75 for a matched-filter solution at two samples per
symbol and RRC roll-off 0.5. The low-pass mode takes the largest eigenvalue
of R, which is 2.00. The radius mode of the CMA and radius-directed errors
is further scaled by 2 c4, where c4 = mean abs(s)^4 at unit mean energy is 1
for QPSK and 1.32 for 16QAM, because the radius error of each ring grows
with its own abs(s)^2. The decision-directed error is linear in the taps
and has no radius mode. The gains are given in the following table.

.. list-table::
   :header-rows: 1

   * - Mode
     - Errors
     - lambda
   * - Rotation between the rows
     - all
     - 1.75
   * - Low-pass
     - all
     - 2.00
   * - Output radius
     - CMA
     - 3.50
   * - Output radius
     - radius-directed
     - 4.62

The figures assume correct ring and point decisions. Wrong decisions at low
SNR only lower the effective gain, so the margins hold at every Es/N0.

PDL raises the power of the strong principal state of the input by 1 + r,
where r = (1 - 10^(-PDL/10)) / (1 + 10^(-PDL/10)) is the degree of
polarization, a factor of 1.33 at 3 dB, the largest PDL of the interface
specification, section 9.4. Every mode gain of that state rises by the same
factor. The step scale of 7.7.3 divides every step by 1 + r of the burst's
own estimate, so the largest mode gain keeps its value without PDL, and the
modes of the weak state fall to 10^(-PDL/10) of it (0.50 at 3 dB). The
estimate is taken from the Stokes cloud of the input samples, noise
included, which is the power that sets the mode gains, so the noise that
lowers the estimate at poor SNR lowers the gains as well. A reading below
the true PDL raises g by the ratio of the two values of 1 + r. The lower
edge of the bound of the interface specification, section 9.4, at 3 dB
(1.9 dB at P = 64, 1.4 dB at P = 8) would raise g by 1.10 and 1.15, and
the finite Stokes window biases the reading high (7.4).

Delay
^^^^^

The loop delay runs from a tap change through the equalizer, the error path
and this unit. A tap set loaded in cycle t first changes the equalizer output
in cycle t + 7 (7.6). The CMA and radius-directed errors are formed here
from ``eq`` and take 7 cycles, so D = 7 + 7 = 14 and the stability limit of
g is 0.1083. A decision-directed error passes the NCO (5 cycles), leaves
carrier recovery 21 cycles after the carrier's own input, at the first
stage at which the symbol's phase is known (carrier recovery, section
7.8.10), and takes 5 cycles here, so D = 7 + 5 + 21 + 5 = 38 and the limit
is 0.0408. Both formats have the same delays. These are the shortest that
the stage rule allows, because the equalizer keeps its tap set in one
register ahead of its products, the carrier phase of a symbol is known only
after the Viterbi-Viterbi window or the search has closed over it, and this
unit has no stage without a multiplier or two adder levels.

The fast CMA step is used for window cycles below ``cma_fast_cycles``. With
``cma_fast_cycles`` at most D, every fast gradient is taken on the seed taps
and lands before the first corrected cycle reaches the equalizer output, so
the fast phase is one open-loop correction of ``cma_fast_cycles * mu`` and
not a closed loop. Up to window cycle D the gradients of all cycles are
taken on the seed taps, which adds 8 x 2^-4 + 6 x 2^-5 = 0.69 for a unit
gain mode with the values below.

Margins at the reset values
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A rotation of the state of polarization at 1 Mrad/s on the Poincare sphere
is 0.5 Mrad/s in Jones space, or w = 1.25e-3 rad per 2.5 ns cycle. The
figures at the reset values (``cma_fast_shift`` = 6, ``cma_fast_cycles`` =
8, ``cma_shift`` = 7, ``dd_shift`` = 9, ``rde_shift`` = 9, ``dd16_shift`` =
9) are given in the following table, for an exact PDL estimate. The mu
column includes the CMA factor of 3/4 on the payload and no PDL scale.
With the scale, g and the margin are the same at every PDL up to 4 dB,
within the 1/8 dB steps of the index. The lag uses the rotation gain of the
strong state.

.. list-table::
   :header-rows: 1

   * - Loop
     - Step
     - mu
     - D
     - Largest mode
     - g
     - Margin, PDL 0 to 3 dB
     - Margin, PDL 3 dB without the scale
     - Lag at 1 Mrad/s (rad Jones)
   * - CMA, window cycles 8 to 31 (closed from 14)
     - ``cma_shift`` = 7
     - 2^-5
     - 14
     - radius
     - 0.109
     - 0.99
     - 0.74
     - 0.023
   * - CMA, window cycles 32 on, DP-QPSK with ``dd_enable`` low
     - ``cma_shift`` = 7
     - 3 x 2^-7
     - 14
     - radius
     - 0.082
     - 1.32
     - 0.99
     - 0.030
   * - Decision-directed, QPSK
     - ``dd_shift`` = 9
     - 2^-6
     - 38
     - low-pass
     - 0.031
     - 1.31
     - 0.98
     - 0.046
   * - Radius-directed, window cycles 32 on
     - ``rde_shift`` = 9
     - 2^-7
     - 14
     - radius
     - 0.036
     - 3.00
     - 2.25
     - 0.091
   * - Decision-directed, 16QAM
     - ``dd16_shift`` = 9
     - 2^-6
     - 38
     - low-pass
     - 0.031
     - 1.31
     - 0.98
     - 0.046

Every loop that runs through the payload keeps a margin of at least 1.25 at
3 dB PDL, and at every PDL up to 4 dB. Without the step scale the
decision-directed loops would fall below 1 from about 2.7 dB. With an
estimate at the lower edge of its bound the decision-directed margin at
3 dB is 1.19 at P = 64 and 1.14 at P = 8, still above 1. At Es/N0 of 20 dB and
3 dB PDL all 10 DP-QPSK bursts of 4,095 cycles hold lock without a re-seed
(``make test-pdl-long``, test ``pdl_long_high``, seed 1), where 5 of 10
diverged at the earlier delay of 44 cycles without the scale.

The CMA over the preamble keeps the full step and a margin of 0.99 for an
exact PDL estimate, and 0.90 at P = 64 and 0.86 at P = 8 with an estimate at
the lower edge of its bound. It is closed only from window cycle 14 to 31,
and over those 18 cycles its radius mode can grow by at most 9% at P = 64
and 14% at P = 8 by the loop model, so it does not diverge. The payload
steps that follow it all have margins above 1.25. A step of 3/4 from window
cycle 14 would give 1.32, but it loses acquisitions at 3 dB PDL in the
reference model (Reference Model Specification, sections 7.9 and 7.16), so
the margin of this loop is left below 1.25 (7.7.9).

On a 16QAM payload the decision-directed loop carries the burst, and its
step is chosen for the tracking target. At ``dd16_shift`` = 9 the time
constant of a rotation is 37 cycles (91 ns), and the lag of 0.046 rad leaves
a crosstalk of -26.8 dB, which at Es/N0 = 15 dB lowers the effective SNR
to about 14.7 dB. At ``dd16_shift`` = 10 the lag doubles to 0.091 rad (-20.8
dB, an effective SNR of about 14.0 dB at 15 dB), which is too close to the
point where 16QAM decisions fail under rotation. The modes of the weak
principal state run at half the gain at 3 dB PDL, so their lag doubles
there. The radius-directed loop keeps a margin of 1.50 at ``rde_shift`` = 8,
while 7 falls below 1.

The CMA lag of 0.023 rad over the preamble leaves a crosstalk of -32.8 dB,
0.030 rad on the payload -30.3 dB, and the QPSK decision-directed lag of
0.046 rad -26.8 dB, with time constants of 18, 24 and 37 cycles. ``cma_fast_shift`` can be set below 6 only with
``cma_fast_cycles`` well below D, because the fast step is above the limit
for the radius mode. A ``cma_shift`` of 6 on the payload or a decision-directed
shift of 8 falls below a margin of 1. Larger shifts are stable and slower. The
accumulator LSB is 2^-21, so at the largest shifts small gradients are lost
to the floor.

Seed and convergence
^^^^^^^^^^^^^^^^^^^^

From the seed the residual error decays with the time constant of the CMA
row. From the identity (low confidence) the CMA converges to a separating
solution in either output order, which takes several hundred cycles and can
exceed the preamble. With ``dd_enable`` low the CMA runs over the whole
of a QPSK burst, and the radius-directed error over the payload of a 16QAM
burst, which is the mode for checking convergence from the identity.

7.7.5 Singularity and divergence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks run every cycle on the current taps and deliver their result 9
cycles later, tagged with the epoch of those taps. That is the seed epoch of
every equalizer output the taps produce, so each verdict carries the epoch
of the outputs it judged. A verdict whose epoch is no longer the current one
when it is delivered is stale. It is dropped, so it neither starts a re-seed
nor stores a healthy response. This covers a verdict on the tail of one
burst that arrives after the next burst's trial or handover load. The DC
response of filter
f is D_f = sum over k of h_f[k], a 2 x 2 matrix with rows X and Y.
Singularity is judged from

``rho = 2 |det D| / ||D||_F^2``,

which is 1 for a scaled unitary response and 0 when both rows see the same
polarization. Divergence is judged from the tap energy
E = sum of ``|h_f[k]|^2`` over all 36 taps (2.0 for the identity seed). The
rules are given in the following table.

.. list-table::
   :header-rows: 1

   * - Result
     - Rule
     - Reset threshold
   * - singular
     - rho^2 < ``singular_min`` / 2^16
     - rho < 0.25
   * - divergent
     - E > ``diverge_max`` / 2^12 (``diverge_max`` is U4.12)
     - E > 12.0
   * - healthy
     - rho^2 >= 4 ``singular_min`` / 2^16 and not divergent
     - rho >= 0.5

In codes, d_f = sat16(floor(D_f / 4)) with 1.0 = 2^11,
det = sat16(floor((d_xx d_yy - d_xy d_yx) / 2^10)) with 1.0 = 2^12,
``F = min(floor(sum |d_f|^2 / 2^10), 65535)``,
``q = floor(F * singular_min / 2^16)``, singular when ``4 |det|^2 < F q`` and
healthy when ``|det|^2 >= F q``. E is summed
from ``floor(h / 16)`` squared, against ``diverge_max * 64``. The checks
assume DC responses within +/-16, beyond which d saturates.

Each healthy result of the current epoch during a burst stores d as the last
healthy DC response, together with the energy offset of each path taken from
the same taps. A result delivered while the match of 7.7.6 runs is not
stored, because the match reads the stored response in those cycles. The
store is cleared at each handover.

The tap set itself is kept for the turn of 7.7.6. Every tenth cycle the
current taps are taken as a candidate. When the check result of the
candidate, 9 cycles later, is healthy and of the current epoch during a
burst, the candidate becomes the kept tap set T and its d the kept response
H. No candidate is kept from a re-seed's start until its turned set is
written. The kept set is cleared at each handover load.

The energy offset of filter f is computed from the taps cut to 12 bits
(``c = floor(h / 16)``). With the tap energy ``e[k] = c_re^2 + c_im^2``,
the energy ``E = sum of e[k]`` and the first moment
``M = sum of (k - 4) e[k]`` (both exact), the offset is

* +2 when 2 M >= 3 E, +1 when 2 M >= E,
* -2 when 2 M <= -3 E, -1 when 2 M <= -E,
* 0 otherwise,

tested in that order. That is M / E rounded to whole taps and limited to
+/-2. The offset is ready with the check result of the same taps.

A path whose energy E is below 1024 (taps of about 0.02 and less, such as
a cross path of a seed on the principal states) has no reliable centre,
because the floor of its cut taps decides it, and gets the offset 0. The offsets of the
first check result of the epoch of each handover load are kept as the
offsets of the burst's seed (7.7.6). The trial loads and re-seeds do not
change them.

7.7.6 Re-seeding
~~~~~~~~~~~~~~~~

A re-seed starts when a check result of the current epoch is singular or
divergent, ``reseed_enable`` is set, the burst is in the equalizer (from its
handover seed load until ``eq`` shows the window's last cycle or its first
truncated cycle), no re-seed is in progress, the seed engine is idle, and at
least 64 cycles have passed since the last seed load. A truncated cycle is
one with ``eq.valid``, ``eq.sb.active`` and ``eq.sb.trunc`` high. Detection
therefore stops in a burst once it is known to be truncated, because its
remaining LLRs are zero and a verdict on its noise tail belongs to no useful
tap set. A re-seed started before the truncation is completed. The new seed
is loaded 34 cycles after the result, with ``evt.tap_reseed`` high in the
cycle of ``taps.load``. The next burst's ``trial.start``,
``trial.seed_valid`` or ``hov.valid``, whichever comes first, ends the
burst's time in the equalizer for this rule and aborts a re-seed in
progress, in the match or in the seed engine. A re-seed also carries the
epoch of its check result and is not loaded when the epoch has changed
since, so no re-seed of one burst is ever loaded over another.

A re-seed keeps the burst's half-symbol shift, its skew and its Omega. The
shift is applied at the equalizer input and is not changed by a seed load.
The new taps are the kept tap set (7.7.5), turned from the polarization
that its DC response describes to the matched source matrix, so every path
keeps the delay and the shape that it had when it was last healthy. A
re-seed without a kept set falls back to a centred seed, described after the
turn.

The source matrix is the newest confident payload estimate of the burst,
built as M = [[a, b], [-conj(b), conj(a)]] from ``reseed``, or the handover
seed matrix of the burst when there is none. Estimates with ``confident``
low are ignored. Because the live stream leads the equalizer, an estimate
can name a burst that has not reached the equalizer yet. An estimate
belongs to the burst whose ``hov.sb.epoch`` equals its ``reseed.epoch``.
One estimate for a later burst is held and becomes the burst's estimate at
that burst's handover.

When a healthy DC response H is stored, the source M is matched to it before
loading. The correlations ``c_ij = sum over b of H[i][b] conj(M[j][b])`` are
formed, the rows are exchanged when ``|c_01|^2 + |c_10|^2 > |c_00|^2 +
|c_11|^2``, and row i of the result is the matched row of M times ``exp(j
arg(c_i,matched * conj(P0)))``, where P0 is the sum of the nine ``precomp``
taps. The phase is taken by a 12-iteration CORDIC whose slave vector follows
the master's rotations, so no angle table is needed (accuracy about 0.03
degrees). Each c_ij is kept as a 16-bit value, floor(c_ij / 2^13) saturated,
before the order test and the phase, so the phase of a matched row also
carries up to sqrt(2) / abs(c) radians of quantization, with abs(c) in those
units (0.05 degrees at 1,560). The result keeps the order and the phase of
each equalizer output, so carrier recovery and the pilots see no exchange.
Without a stored response M is loaded as it is. The match ends 18 cycles
after the result and starts the seed engine (7.7.2).

Turned tap set
^^^^^^^^^^^^^^

With a kept tap set T and its DC response H (7.7.5), the new taps are

``W[k] = G T[k]``, with ``G = P0 M' H^-1``,

where M' is the matched source above and the product acts on the rows of
each 2 x 2 tap. The DC response of the new taps is therefore P0 M', that of
the centred seed, and each path keeps the delay and shape that it had when
it was last healthy. The rows of G undo whatever mixing the kept taps had
taken on before the check found them healthy. When the estimate agrees with
the kept taps, G is the identity within its quantization and the re-seed
restores the kept taps.

In codes, G and the intermediate B = P0 H^-1 are 16 bits with 1.0 = 2^12,

``G = sat16(floor(M' B / 2^14))``,

``F_2r+c[k] = sat24(floor((G[r][0] T_c[k] + G[r][1] T_2+c[k]) / 2^4))``

in the accumulator format, with every complex product exact and T in the
tap format. B is formed from H over 18 cycles, while the match runs. The
determinant of H and P0 conj(det H) are each cut to 16 bits at their own
power of two, and the reciprocal of abs(det H)^2 is taken from a 64-entry
table with one Newton step (relative error about 2^-14). B is saturated to
+/-8, which the rho >= 0.5 of a healthy response never reaches for an
equalizer near unit gain. The turn starts with the seed engine's job for the
re-seed. It has 32 multipliers of its own for G and the taps and 34 for B.
G is formed in the first three cycles, and tap k is multiplied in cycle
s + 4 + k and written in s + 6 + k, so the load cycle is that of the seed
engine. The engine's centred seed is
built as well but is loaded only without a kept set.

Centred seed
^^^^^^^^^^^^

Without a kept set the re-seed is built by the seed engine from the matched
source, the burst's own principal state and table entry (``hov.acq.pmd_*``
of its handover) and loaded from the buffer of the burst's half, the minus
buffer when the burst runs at shift h and the plus buffer otherwise. The
skew between the polarizations on the skewed half is part of that filter.
Any delay that the taps have learned since the handover is kept to the
nearest tap by moving each path.

Each path f is moved by the offset

``o_f = max(-2, min(2, e_f - e0_f))``,

where e_f is the energy offset of the last healthy taps (7.7.5) and e0_f
that of the burst's handover seed, taken from the first check result of
the handover load's epoch. A path whose taps have kept the seed's energy
centre is therefore not moved. The engine writes tap k of filter f at tap
k + o_f with taps outside 0 to 8 dropped and the emptied taps zero. Without
a stored response every offset is 0.

7.7.7 Events and reset
~~~~~~~~~~~~~~~~~~~~~~

``evt.tap_reseed`` pulses once per re-seed. ``evt.tap_dd`` is set by the
first decision-directed tap write of a burst of either format and cleared
by the next handover seed load.

Reset clears the epoch to zero, the handover flag, the burst and mode flags,
the burst format (to QPSK), the step scale (to 256), the radius-directed
stop, the last equalizer
cycle and the bound B (to 32), both estimate slots, the healthy response,
the hold-off, the re-seed sequence, the replay count, the pending decision,
the burst's decision and half, the full-seed flag, the trial loads in
progress, the seed engine's job, the burst shift and the valid bits of
every pipeline, the kept tap set's valid bit and the candidate's cycle
count, and it sets the rotation pair and its copy to (16384, 0). The tap
accumulators, the seed buffers, the kept and candidate tap sets, the turned
set, the burst's PMD fields and the sample RAM are not cleared.
``taps.load`` stays low until the first
trial or handover load, and until then ``taps.re`` and ``taps.im`` are
undefined. No gradient is accepted before the first handover load, and no
RAM word is read that was not written since reset.

7.7.8 Assertions
~~~~~~~~~~~~~~~~

The checker ``osd_tap_update_sva`` holds the properties in the following
table. A property that looks back counts only the cycles since the last
reset, because a reset clears the epoch without a load and drops the sources
in flight. A reset of one cycle therefore neither fires such a property nor
satisfies it.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_no_stale_write``
     - a tap write that keeps the epoch comes from an accepted error cycle
       5 cycles earlier or an equalizer cycle 7 cycles earlier that carried
       that same epoch
   * - ``a_verdict_current``
     - a re-seed starts only on a singular or divergent verdict whose epoch
       equals the current epoch, while the burst is in the equalizer and
       not truncated
   * - ``a_no_reseed_after_stale``
     - a re-seed load is preceded by its start 21 cycles earlier, with no
       other seed load between, so a stale verdict never leads to a re-seed
   * - ``a_seed_after_handover``
     - ``hov.valid`` after a full seed request is followed ``HOV_SEED_LAT``
       = 13 cycles later by a load with the next epoch
   * - ``a_epoch_with_load``
     - the epoch changes only with ``taps.load``, or at a reset
   * - ``a_reseed_loads``
     - ``evt.tap_reseed`` comes with a load and a new epoch
   * - ``a_dd_on_write``
     - ``evt.tap_dd`` rises only with a tap write
   * - ``a_trial_load``
     - ``trial.start`` is followed ``TRIAL_LOAD_LAT`` = 16 and 18 cycles
       later by loads, each with the next epoch
   * - ``a_trial_deadline``
     - ``trial.decided`` comes exactly 33 cycles after ``trial.start``
   * - ``a_decided_before_window``
     - window cycle 0 of a burst with a trial reaches ``in`` at least 2
       cycles after its ``trial.decided``, and no trial is then undecided
   * - ``a_handover_half``
     - the handover load takes the minus buffer exactly when the burst's
       decision was h
   * - ``a_trial_shift_range``
     - ``trial.shift`` is -1, 0 or +1
   * - ``a_one_source``
     - at most one source is accepted in a cycle
   * - ``a_cma_window``
     - a CMA source has n < 32, or F = 0 with ``dd_enable`` low
   * - ``a_rde_window``
     - a radius-directed source has F = 1, n >= 32 and no error source
       accepted since the last handover or re-seed load
   * - ``a_dd16_start``
     - an error source accepted with F = 1 has n >= B + ``rde_cycles``, with
       B tracked from ``eq`` and ``evt.tap_reseed`` as in 7.7.3

7.7.9 Limits
~~~~~~~~~~~~

The estimate-to-burst rule of 7.7.6 needs the burst's live epoch in
``hov.sb.epoch``, the value that the Stokes estimator sends on
``reseed.epoch``. If the handover carries another value, no payload estimate
is used and every re-seed falls back to the handover seed. The stability
and lag figures of 7.7.4 are derived from the loop model, not measured by
the project's tests.

The CMA loop over the preamble, closed from window cycle 14 to 31, has a
margin of 0.99 by the loop model (0.86 to 0.90 with a low PDL estimate),
below the 1.25 that the payload loops keep. Its step is set for
convergence within the preamble. The fast open-loop phase leaves the radius
error of the first payload cycles up to about twice its seed value, which
the payload loops then remove.

The step scale rests on the PDL estimate of the burst's preamble. A reading
below the true PDL raises the loop gains by the ratio of the two values of
1 + r (7.7.4), and a PDL above 4 dB raises them beyond the scale's range.

The turn of a re-seed is flat over frequency. A change of the principal
state between the kept taps and the fault is therefore not followed, and
the loops must remove it after the load. Mixing that the kept taps had
taken on is undone only where it is flat over frequency. A re-seed without
a kept set (a fault before the first healthy candidate of the burst, about
20 cycles after the handover load) uses the centred seed, which keeps Omega
as estimated at the handover and any further delay of each path only to
the nearest tap, so second-order PMD and a turned principal state are lost.
On the skewed half such a re-seed after the principal states have turned
loses lock, because centring each path to the nearest tap does not keep the
skew of the turned channel. This was measured when every re-seed was
centred (top-level test half_reseed at P = 8, seed 1).

A handover that has to build its own seed (no ``trial.seed_valid``, when
the Stokes result comes after t0 + 150) loads at ``hov.valid`` + 17.
Window cycles 0 and 1 then pass the equalizer on the previous set, and the
frequency search (from window cycle 1) and frame sync see them. This case
lies past the deadline of the Stokes solver and is not covered further.

A burst whose trial started but gave no decision takes the plus buffer with
its PMD filter, although its half was not checked.

The score of the trial separates the halves through the PMD filter. With
Omega = 0 (weak lines, or no estimate) and a DGD near half a symbol, both
readings sample each principal state the same distance from a symbol
centre, the summed output power is alike at both shifts, and the decision
is left to noise.

The PMD filters have five taps and are cut with the pre-compensation to
nine. The fit of the delay filter leaves an error of 3.7% rms of the band at
half a sample and 1.3% at an eighth of a sample, as printed by the table
generator.
