7.2 osd_burst_seq
-----------------

The burst sequencer keeps the time base, takes the grants, places burst
starts on the live bus and matches them against the head grant. It owns the
two acquisition contexts with their preamble snapshots, the handover
register, the ONU context table and the 160-cycle delay line, and it builds
the sideband of the main path. It is split into a grant queue, a detector,
the contexts, the table, the delay line and a queue of reports without data.
It also schedules the sequencer's part of the half-symbol trial (7.2.5).

Grants are checked in the acceptance cycle, in the order of the validity
table, against the time base and against the end of the previous valid grant
(``win_start + win_width + length``). A valid grant enters a 16-entry queue
with its report slot. The oldest entry is the head grant, read from the queue
at its read pointer. Two offsets locate the live bus against its window: the
arrival cycle minus the window start and minus the window end. Both are
registered every cycle for the head entry and for the entry behind it, and a
registered copy of the pop selects between them. A match or close decided
late in one cycle therefore only steps the queue pointers, and the next head
and its offsets are ready in the following cycle. The window tests of every
sub-block position are comparisons of the offsets with small constants. The
window closes when the offset against the window end shows that no later
start can be placed inside it.

Both values of the grant's ``fmt`` are accepted. The format is kept with the
grant and its event, goes out in ``sb.fmt`` on every cycle of the window and
is copied into the report, including the reports without data. Detection,
acquisition, the context table and the write-back are the same for both
formats, because the preamble and the pilots are DP-QPSK in every burst.

The detector compares each sub-block power with ``DET_ON`` and ``DET_OFF``
and keeps the length of the current run of each kind across cycles. A run is
recognised in the cycle of the sub-block that completes it, and the start or
loss is placed at the first sub-block of the run. Because the start run is at
most ``NSB + 1`` sub-blocks, a start is always known by the end of cycle
t0 + 1, and matching, context allocation and the event of the burst are
decided in that same cycle. The job start for the timing and Stokes units and
for the front-end gain measurement is a register output in cycle t0 + 2.

7.2.1 Detector states
~~~~~~~~~~~~~~~~~~~~~

The detector has three states, listed in the following table.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - ``DET_ARMED``
     - waits for ``det_count`` sub-blocks above ``DET_ON``
     - a start is placed (to ``DET_HOLD`` if it is matched, else ``DET_TAIL``)
   * - ``DET_HOLD``
     - matched burst, L cycles from t0, loss and power step are watched
     - cycle t0 + L begins
   * - ``DET_TAIL``
     - waits for ``loss_count`` sub-blocks below ``DET_OFF``
     - the loss run is complete (the run may have begun during the hold)

The first loss of a received burst is judged once. It truncates the burst
when it is placed more than three sub-blocks (24 symbols) before the placed
start plus L cycles. A sub-block above the measured burst power shifted left
by ``step_shift`` sets the collision flag of the burst while it is held, from
the cycle after the front end delivers the gain measurement. The flag is
written into the burst's event one cycle after the sub-block and reaches the
report as described in 7.2.4.

7.2.2 Contexts and handover
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A matched start takes a free context and writes an entry into a four-deep
event queue. When both contexts are free, the one not taken by the previous
start is chosen. At legal spacing a burst therefore never takes the snapshot
buffer of a burst whose trial is still pending (7.2.5). The context collects
the entry armed for the head grant, the gain measurement, the clock phase, the
first-order PMD estimate and the Stokes result. The event holds
everything the sideband needs (window cycle 0, length, tags, slot,
``det_sample``) and later receives the truncation and collision of the burst.

When the Stokes result of a context arrives, the context is moved into the
handover register in the next cycle and freed. If the handover register still
holds an older burst, the context stays busy until it is free, so the
handover order always follows the start order. The delay-line output takes
the handover register when window cycle 0 of the matching event leaves the
delay line. The gain is chosen at that point, the measured gain unless the
loss was placed in a cycle up to t0 + 5 or no measurement came, and the
frequency prior is marked valid when ``freq_prior_enable`` is set and the
entry was valid.

When the clock result of a context arrives, the context also takes the
stored offset for the seed, the entry's frequency with its valid bit and
``offset_seed_enable``. Each context multiplies the frequency it holds by
``gd_coef`` in every cycle,

``step = floor(floor(freq / 2^4) gd_coef / 2^14)`` modulo 2^16,

the group delay in 2^-16 turns, and a measured clock phase is stored as
that phase plus the step of the previous cycle when the offset is valid and
the correction enabled. The offset taken is the frequency from which that
step was formed, so the step and the offset always agree. With tc the cycle
of the clock result (t0 + 40, a cycle earlier at P = 8), the phase with the
step is stored at the end of tc (7.2.3 gives the last table write that
reaches the offset and the step). The offset and its valid bit move
with the context into the handover register. A fallback phase
from the context is stored without the step, because it was written back
from the interpolator of an earlier burst and holds its group delay. The
PMD estimate is still accepted only with the burst's own phase. The
handover, the trial and the report carry the stored phase.

7.2.3 ONU context table
~~~~~~~~~~~~~~~~~~~~~~~

The table is one ``osd_ram_1p`` of 256 words of ``osd_ctx_t`` with a
written-since-reset bit per entry. A read of an entry that was never written
does not access the RAM and returns zero. The single port is given each cycle
to the first of the requests below.

.. list-table::
   :header-rows: 1

   * - Priority
     - Request
     - Access
   * - 1
     - write half of an APB write (the cycle after its read)
     - entry write with the strobed bytes merged into the word read (none
       without strobes), ``ack``
   * - 2
     - write-back held from the previous cycle
     - full entry write, valid set
   * - 3
     - write-back
     - full entry write, valid set
   * - 4
     - arming read of a new head grant
     - read, result in the next cycle
   * - 5
     - APB read or the read half of an APB write
     - read, ``ack`` in the next cycle for a read

Every write is broadcast to the head grant, both contexts and the handover
register. A record of the same ONU takes the fields that it has not consumed.
A record that changes hands in the cycle of a write takes the write on its
way, so the context allocated from the head grant, the handover register
loaded from a context and the handover taken from either hold the write of
that cycle. Each takes it through a 2:1 multiplexer behind the broadcast, as
the contexts do, and no cycle is added. An arming read whose result returns
in the cycle of a write to the same ONU takes the written entry.

The last broadcast that reaches each field is listed in the following table,
with tc the cycle of the clock result (7.2.2) and th the cycle in which
window cycle 0 leaves the delay line (window cycle 0 + 159).

.. list-table::
   :header-rows: 1

   * - Field
     - Last broadcast taken
   * - Context gain
     - t0 + 15
   * - Context clock phase and its valid bit
     - tc - 1
   * - Offset and group-delay step of the seed
     - tc - 2
   * - Frequency prior
     - th

7.2.4 Delay line
~~~~~~~~~~~~~~~~

The live bus is stored in four ``osd_ram_1p`` banks (XI, XQ, YI, YQ) of 80
words of ``4 P FE_W`` bits and a two-bit bank of valid flags. Even cycles are
held in a register and written together with the following odd cycle. The
oldest pair is read on even cycles, so no macro sees a read and a write in
the same cycle. The read data is taken in the following odd cycle only,
because a macro can change it on the write of that cycle. The even half goes
to the output register, and the odd half to the register that held the even
cycle for the write, which passes it to the output register in the next even
cycle. The delayed bus therefore carries every live cycle 160 cycles later.
The assertions ``a_data_read_fresh`` and ``a_valid_read_fresh`` check that
every macro whose read data is taken was read in the cycle before. Reads
begin once 79 pairs have been written after reset, and the bus is not valid
before that.

The sideband is prepared one cycle ahead from the head of the event queue. A
window starts when the live cycle leaving the delay line reaches window cycle
0 and ends after L + 1 + ceil(34 / P) cycles. ``trunc`` is set from the cycle
holding the placed loss. ``hov.valid`` is asserted with window cycle 0, with
the sideband of that cycle and the handover register.

A power step can be seen at any time while the burst is held, up to
t0 + L, but window cycle 0 leaves the delay line near t0 + 160. The handover
therefore carries in ``hov.acq.collision`` only a step seen by then. The
sideband field ``sb.collision`` of every window cycle carries the flag of the
event as it stands when that cycle leaves the delay line. The last window
cycle leaves at t0 + L + 159 or later, so its ``sb.collision`` includes every
step of the burst. The monitor sets the COLLISION flag and status when
``sb.collision`` of the last window cycle is set.

7.2.5 Half-symbol trial
~~~~~~~~~~~~~~~~~~~~~~~

Each context has a snapshot buffer, an ``osd_ram_1p`` of two words of
4 x 2P x FE_W bits (5,120 bits a word at P = 64, 640 at P = 8), which holds
live cycles t0 + 4 and t0 + 5 of its burst in all four lanes. A trial record
per context keeps the burst's sequence number and its age in cycles since t0,
and every trial step is taken at a fixed age. The record is rewritten when
its context is taken by a new burst, which drops the trial of the older one
(only below the legal spacing).

In the cycle after a start is matched, the window of the previous received
burst is checked. The snapshot cycles may only be placed when that window's
last live cycle lies at or before t0 - 25, so that it leaves the delay line
by t0 + 135 and no window cycle is on ``dly`` from t0 + 136 to t0 + 139. The
burst's own window starts on ``dly`` at t0 + 158 or later. At legal spacing
the check always passes.

At t0 + 128 ``trial.prepare`` is pulsed for one cycle when the burst is
found, with ``trial.offset`` and ``trial.offset_valid`` (the stored offset
for the seed) and the PMD fields of the burst as the handover would give
them. The PMD fields hold from then until ``trial.seed_valid``. The tap
update forms the rotation pair of the burst from them before the trial
starts. The assertion ``a_prepare_before_start`` checks that every
``trial.start`` has ``trial.prepare`` exactly 8 cycles before it.

At t0 + 135 the record decides whether the trial runs. It runs when
``trial_enable`` is set, the window check passed, and the burst is still
found by its sequence number in its context or in the handover register. The
gain and clock phase are then taken as the handover would give them at that
point (context gain after an early truncation known by then, fallback
phase when the clock line never came) and held on ``trial.gain`` and
``trial.clk_phase``. At t0 + 136 ``trial.start`` is pulsed for one cycle
with ``trial.pmd_tau``, ``trial.pmd_p1`` to ``trial.pmd_p3`` and
``trial.pmd_weak`` of the burst as the handover would give them. The buffer
is read at t0 + 135 and t0 + 136, and the two
words replace the delay-line output at t0 + 137 and t0 + 138. Those cycles
have ``valid`` high, ``sb.trial`` set, ``sb.cycle`` the snapshot index and
every other sideband field zero. The delay-line data of those two cycles is
dropped, and the window state is not affected.

At t0 + 150 the burst is looked up again, and a Stokes result that arrives
in that cycle is taken from the Stokes port. At t0 + 151 ``trial.seed_valid``
is pulsed for one cycle with ``a``, ``b`` and ``confident`` of that result
and the PMD fields, which are the values the handover will carry. The pulse
requests the full seeds of the burst and is given whether the trial runs or
not. No pulse is given when the burst is no longer found or no Stokes result
has arrived (past the T_STK_DONE bound), and the tap update then builds the
seed at the handover. A reset clears every record,
so no snapshot or seed of a burst from before the reset is issued.

The steps are listed with their cycles in the following table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t0 or t0 + 1
     - record written with the match
   * - t0 + 1 or t0 + 2
     - previous window checked against t0 - 25
   * - t0 + 4, t0 + 5
     - live cycles written to the snapshot buffer
   * - t0 + 128
     - ``trial.prepare`` with the offset and the PMD fields
   * - t0 + 135
     - trial decided, gain and clock phase taken, buffer word 0 read
   * - t0 + 136
     - ``trial.start`` with the PMD fields
   * - t0 + 136
     - buffer word 1 read
   * - t0 + 137, t0 + 138
     - snapshot cycles on ``dly``
   * - t0 + 150
     - Stokes result looked up
   * - t0 + 151
     - ``trial.seed_valid``, record freed

7.2.6 Timing
~~~~~~~~~~~~

The cycle counts of the sequencer are listed in the following table. Live
cycles are counted from t0.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Start confirmed, matched, context and event written
     - t0 or t0 + 1
   * - ``acq.start``, ``det.agc_start``
     - t0 + 2
   * - ``acq.live_active``
     - t0 + 2 to t0 + L + ceil(34 / P)
   * - Truncation update of the event after the loss is confirmed
     - 2
   * - Collision update of the event after the sub-block
     - 1
   * - Head grant valid after a grant enters an empty queue
     - 1
   * - Arming read done after the head grant becomes valid
     - 2 when the table is free
   * - Invalid grant, and EARLY, MISSED or COLLISION on closing or
       matching, to ``rpt.seq_valid``
     - 2
   * - Stokes result to handover register
     - 1 when the register is free
   * - ``trial.start`` / snapshot cycles on ``dly`` / ``trial.seed_valid``
     - t0 + 136 / t0 + 137 and t0 + 138 / t0 + 151
   * - Live bus to delay-line output
     - 160
   * - APB read to ``ack`` / APB write to ``ack``
     - 1 / 1 after the table port is granted

7.2.7 Rules decided in the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves the following points open, and the sequencer
resolves them as stated.

* ``det_count`` above ``NSB + 1`` is taken as ``NSB + 1`` (9 at P = 64 and
  2 at P = 8), so the job start of t0 + 2 is kept. A count of zero is taken
  as one, and so is a ``loss_count`` of zero.
* While ``rx_enable`` is low, no start is placed.
* A start that consumes no grant (before the head window, with no grant
  pending, or after the head window in the last cycle before it closes) is
  counted in ``CNT_UNMATCHED``. Only a start before the head window is
  remembered for EARLY.
* After a start that is not matched, the detector does not hold. It waits in
  ``DET_TAIL`` for the loss, so the early burst hides any start until its
  power drops.
* A matched start that finds no free context, or a full event queue, is held
  for its L cycles like a received burst. Its report has status COLLISION and
  the COLLISION flag, and the other fields are zero.
* The gain measurement (``det.agc_done``) belongs to the context of the
  latest job start.
* A clock result with ``clk_weak`` set takes the context phase with
  ``clk_fallback`` when the entry is valid, and keeps the measured phase
  without ``clk_fallback`` otherwise.
* A clock result that has not come by the move to the handover register is
  replaced by the context phase with ``clk_fallback`` when the entry is
  valid, and by zero otherwise.
* A PMD estimate is kept only when the context already holds the burst's own
  clock phase and ``pmd_weak`` is low. Otherwise, and when no estimate has
  come, the context carries Omega = 0 (``pmd_tau`` 0, p = (16384, 0, 0),
  ``pmd_weak`` set), which it holds from allocation.
* A Stokes result that has not come by window cycle 0 is replaced by the
  identity seed with ``confident`` low, and the context is freed there.
* A power step seen while the burst is held reaches the report at any time,
  through ``sb.collision`` of the last window cycle. A truncation chooses the
  context gain only when it is known by window cycle 0, and for the trial
  only when it is known by t0 + 135.
* A truncation confirmed after its loss cycle has left the delay line sets
  ``trunc`` from the confirmation onward.
* A window that would run into the next one ends one cycle before it, with
  ``last`` set. This can only happen below the legal guard.
* A write-back that meets the write half of an APB write is written one cycle
  later. When both name the same entry, the held write-back takes the
  strobed bytes of the APB word first, so those bytes win and the rest of
  the entry keeps the written-back value, as the interface specification
  states. The write-back mask is not used, because the table is always
  written with a full entry.
* The write half of an APB write with ``pstrb`` zero is acknowledged without
  writing the RAM, so it neither creates the entry nor forwards anything.
* An APB word write to an entry that was never written creates the entry with
  the other word zero.
* A grant entering an empty queue becomes the head one cycle later. A start
  placed in that cycle is treated as having no grant pending.
