7.11 osd_regfile
----------------

The register file is an APB4 completer with the map of the interface
specification, and it holds the report queue. Register accesses complete in
the access phase without wait states. An access in the ONU context window
(0x800 and up) raises a request on ``osd_ctx_if`` in its first access cycle
and completes one cycle after the sequencer acknowledges it, so the read data
comes from a register. ``pready`` is low while ``rst`` is high.

The report queue has 16 slots in a ring. A reservation takes the tail slot,
and the sequencer and the monitor fill slots in any order, in the same cycle
if they choose, always into different slots. The head slot is copied into an
output register when it is filled and sent as four beats. The slot is freed
after the last beat's handshake, and the per-status counter of the report is
incremented then. The slots are held in flip-flops (16 x 256 bits), because
two writers and a beat-wise reader would need three ports on a RAM macro.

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
