7.11 osd_regfile
----------------

The register file is an APB4 completer with the map of the interface
specification, and it holds the report queue and the monitor registers.
Register accesses complete in the access phase without wait states. An access
in the ONU context window (0x800 and up) raises a request on ``osd_ctx_if``
in its first access cycle and completes one cycle after the sequencer
acknowledges it, so the read data comes from a register. The request carries
``pwdata`` and ``pstrb`` unchanged, and the sequencer merges the strobed
bytes into the entry. A CAP_DATA read of a filled word sends ``cap_read`` to
the monitor in its first access cycle and completes two cycles later with
the registered word. ``pready`` is low while
``rst`` is high.

The report queue has 16 slots in a ring. A reservation takes the tail slot,
and the sequencer and the monitor fill slots in any order, in the same cycle
if they choose, always into different slots. The head slot is copied into an
output register when it is filled and sent as four beats. The slot is freed
after the last beat's handshake, and the per-status counter of the report is
incremented then. The slots are held in flip-flops (16 x 256 bits), because
two writers and a beat-wise reader would need three ports on a RAM macro.

The monitor registers are loaded from the report the monitor fills (and the
20-bit acquisition frequency beside it) in the fill cycle. Each MON counter
is written with ``(clear ? 0 : count) + increment``, which gives the outcome
of a clear meeting a fill that the interface specification states. The
running EVM and SNR add one eighth of the difference with an arithmetic
shift. CAP_CTRL writes with ARM or CANCEL are passed to the monitor as
registered one-cycle pulses, together with the fields of that write.

The queue's stages are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Fill to slot
     - 1
   * - Filled head to output register and first beat valid
     - 1
   * - Beat to beat
     - 1 while ``rpt_tready`` is high
