7.1 osd_frontend
----------------

The front end registers the four ADC lanes, removes the DC offset of each
lane, corrects the fractional skew of each lane and orthogonalizes I and Q of
each polarization. Its output is the live bus, which is exactly 8 cycles
(``LAT_FE``) behind the ADC ports, saturated to the front-end format. The unit
also measures the sub-block power for burst detection and the burst gain that
the timing unit applies at the delay-line output. ``live.valid`` rises 8
cycles after reset and stays high, and ``live.sb`` is always zero.

Formats
~~~~~~~

The formats inside the unit are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - Front-end sample
     - 10
     - signed, 4 codes per ADC LSB
   * - DC estimate
     - 27
     - signed, FE LSB with 16 fractional bits
   * - Skew and interpolation weights
     - 16
     - signed Q1.14
   * - IQ coefficients beta and gamma
     - 27
     - signed, 24 fractional bits, the top 16 bits (Q1.14) are applied
   * - Sub-block power
     - 24
     - unsigned, FE LSB squared, saturated
   * - Burst gain
     - 16
     - unsigned U5.11, 1.0 = 2048

Pipeline
~~~~~~~~

The main path has the stages below. The cycle count is the register at which
each step ends, counted from the ADC ports.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 1
     - input register
   * - 2
     - DC subtraction (ADC code times 4 minus the rounded estimate), saturation
   * - 3
     - hold of the cycle, so that the next cycle's first samples are known
   * - 4
     - four skew products per sample
   * - 5
     - sum, rounding and saturation
   * - 6
     - IQ products beta Q and gamma I
   * - 7
     - corrected Q = beta Q - gamma I, rounding and saturation
   * - 8
     - live-bus register

The per-sample steps are lane modules, so that each is mapped once in
synthesis. They are listed in the following table with their cycles and
their number of instances.

.. list-table::
   :header-rows: 1

   * - Lane module
     - Cycles
     - Instances
     - Parent
   * - ``osd_fe_dc_lane``
     - 2
     - 8P (``g_dc[l].g_lane[k]``)
     - ``osd_frontend``
   * - ``osd_fe_deskew_lane``
     - 4 and 5
     - 2P in each of the four lanes
     - ``osd_fe_deskew``
   * - ``osd_fe_iq_lane``
     - 6 and 7
     - 2P in each polarization
     - ``osd_fe_iq``
   * - ``osd_fe_power_block``
     - 3 to 7
     - P / 8, one per sub-block
     - ``osd_fe_power``

The DC and IQ loops, the skew weights, the hold of the cycle and the burst
gain stay in the parents. A skew lane takes the five samples of its window
from the hold and from the neighbouring lanes. The skew weights and the IQ
coefficients are registered once for every 16 lanes, each copy loaded with
the same value in the same cycle, so that no register drives all 2P lanes.

DC removal
~~~~~~~~~~

Each lane keeps a first-order estimate of its mean. The raw ADC samples of a
cycle are summed in a tree, and the estimate moves by the difference between
the cycle mean and the estimate times 2^-dc_shift every cycle. The loop sees
the mean 5 cycles late, so shifts below 4 are raised to 4. The estimate is
rounded to the FE LSB before it is subtracted. Clearing ``dc_enable`` clears
the estimate.

Skew correction
~~~~~~~~~~~~~~~

Output sample k of a lane is the lane interpolated at position k + d, where d
is the lane's ``DESKEW`` value in samples (Q0.15, from -1 to just below 1). A
lane whose sample k holds the signal of instant k - d is therefore corrected
by programming d. The interpolator is a four-tap cubic Lagrange filter. For d
of zero or more it uses samples k - 1 to k + 2 with fraction d, and for a
negative d it uses samples k - 2 to k + 1 with fraction d + 1. The window
reaches two samples into the previous and the next cycle. The weights are
computed from the register in a three-stage pipeline, and a value of zero
passes the lane unchanged.

IQ orthogonalization
~~~~~~~~~~~~~~~~~~~~

Each polarization passes I unchanged and replaces Q by beta Q - gamma I.
Gamma removes the I component from Q and beta equalizes the Q power to the I
power, which is the Gram-Schmidt procedure without a divide. Both
coefficients adapt every cycle from 16 output samples per polarization (every
P/8-th sample at P = 64). Gamma moves by 2^-iq_shift in the direction of the
sign of the I-Q correlation, and beta in the direction of the sign of the I
power minus the Q power. Because only signs are used, the convergence rate
does not depend on the burst power. The dither in the locked state is one
step. Shifts below 4 are raised to 4, beta is held in [0.5, 2) and gamma in
[-1, 1). Clearing ``iq_enable`` resets beta to 1 and gamma to 0.

Detector power
~~~~~~~~~~~~~~

Sub-block s of a cycle covers samples 16 s to 16 s + 15 (8 symbols) of both
polarizations. Its power is the sum of the squares of the four lanes, taken
after DC removal and ahead of skew and IQ correction. That tap leaves enough
cycles for the squares and a three-stage tree within the 8 cycles, and the
two corrections change the power only by the residual IQ imbalance.
``det.sub_power`` and ``det.pwr_valid`` belong to the cycle on the live bus in
the same clock cycle.

The reset values of ``DET_ON`` (0x2000) and ``DET_OFF`` (0x1000) follow from
the levels in the following table, for an ADC with a noise floor of 1 LSB RMS
per lane and a burst level of 16 LSB RMS per lane at 0 dB. The weakest burst
of a 20 dB step (-12 dB) keeps its mean 3.3 dB above ``DET_ON``, and the idle
floor stays 5.7 dB below ``DET_OFF``. With the earlier ``DET_ON`` of 0x4000 at
0.93 of the -12 dB mean, the reference model placed 99 of 1,000 such bursts
more than 16 symbols late, and frame sync then failed on them. At 0x2000
every start fell within 6 symbols of the true one.

.. list-table::
   :header-rows: 1

   * - Input
     - Mean sub-block power
   * - idle (floor and quantization)
     - 1,100
   * - burst at -12 dB
     - 17,700
   * - burst at 0 dB
     - 263,000
   * - burst at +8 dB
     - 1,660,000

Burst gain
~~~~~~~~~~

``det.agc_start`` comes with live cycle t0 + 2. The sub-block powers of live
cycles t0 + 2 to t0 + 5 (4 cycles) are summed to the total T, and the gain is

  g = AGC_TARGET * sqrt(2 / P_s), P_s = T / (8 P),

where P_s is the mean of abs(x)^2 + abs(y)^2 per sample in FE LSB squared.
After the gain (SMP LSB = FE code times g) the RMS per polarization equals
``AGC_TARGET`` in SMP LSB. T is normalized to a mantissa in [1, 4) by an even
shift, a 256-entry table gives the reciprocal square root within 0.4 percent,
and one Newton step brings it within 3e-5. The result is rounded and
saturated to U5.11. ``det.agc_done`` is asserted for one cycle at t0 + 15 at
P = 64 (t0 + 14 at P = 8), with ``det.agc_gain`` and ``det.agc_power`` (T / (4 P
/ 8), the mean sub-block power), which hold until the next result. A zero
power gives the largest gain.

The gain code spans 1/2048 to 32. With ``AGC_TARGET`` at its reset value of
512, it saturates below a per-polarization RMS of 16 FE LSB (4 ADC LSB), and
clipping of the ADC sets the upper end near 90 ADC LSB per polarization, so
the usable range is about 27 dB.

Clipped bursts
~~~~~~~~~~~~~~

Above the usable range the ADC clips, and the gain is measured on the
clipped samples, because those are the samples that the rest of the receiver
sees. The gain therefore puts the mean power of the clipped burst at
``AGC_TARGET``. It is higher than the gain that the unclipped signal would
need, by the power lost in clipping. The reference model's receiver measures
the gain in the same way, and a clipped burst is verified against that
measurement, not against the analytic gain of the model's truth values. The
loss measured by ``gain_high`` (seed 1) is given in the following table.

.. list-table::
   :header-rows: 1

   * - Burst power
     - Signal RMS per lane
     - Loss at P = 8
     - Loss at P = 64
   * - +16 dB
     - 101 ADC LSB
     - 1.40 dB
     - 1.52 dB
   * - +18 dB
     - 127 ADC LSB
     - 2.80 dB
     - 2.72 dB
   * - +20 dB
     - 160 ADC LSB
     - 4.07 dB
     - 4.12 dB

The loss is the model receiver's gain over the analytic gain, in dB of
amplitude.

The power path has room for every clipped burst. A sub-block of full-scale
samples (ADC code 127, FE code 508) has a power of 16,516,096, below the
field limit of 2^24 - 1. The field can saturate only when every sample of a
sub-block sits at the negative end of the FE range (-512). The adder tree
over the sub-blocks of a cycle is signed, so every power enters it with a
zero bit above its top bit (``PWR_W + 1`` bits). Without it a clipped
sub-block, whose power reaches 2^23, would be added as a negative number.
The total T has ``PWR_W`` + log2(P / 8) + 2 bits and holds the four cycles
without overflow.

Registers
~~~~~~~~~

The unit reads the registers below.

.. list-table::
   :header-rows: 1

   * - Register field
     - Use
   * - ``CTRL.dc_enable``
     - DC loop on, or estimate cleared
   * - ``CTRL.iq_enable``
     - IQ loop on, or identity
   * - ``FE_CFG.dc_shift``
     - DC loop step 2^-dc_shift per cycle, 4 to 15
   * - ``FE_CFG.iq_shift``
     - IQ coefficient step 2^-iq_shift per cycle, 4 to 15
   * - ``DESKEW_X``, ``DESKEW_Y``
     - lane delay d in samples, Q0.15
   * - ``AGC_TARGET``
     - RMS per polarization after gain, SMP LSB

Verification status
~~~~~~~~~~~~~~~~~~~

A scratch testbench at P = 8 checked the 8-cycle latency with every
correction off, the sub-block power against a direct sum and the burst gain
against the formula above (exact to the LSB for one case). In the top-level
test ``gain_high`` (seed 1) the gain codes of the three clipped bursts were
within 0.005 dB of the model receiver's at P = 8 and at P = 64. The
top-level tests ``dc_offset`` and ``dc_step`` drive ADC offsets of up to
41 LSB at ``dc_shift`` 12 and 4 and check the bursts, the gain and the SNR
against the model receiver. The IQ loop and the skew interpolator run in
every top-level test, but no test drives an IQ imbalance or a lane skew.
