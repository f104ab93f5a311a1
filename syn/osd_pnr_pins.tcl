# =============================================================================
# osd_pnr_pins.tcl : clock pin in the middle of the bottom edge
# =============================================================================

# The clock tree is rooted at the die centre. Left to the pin placer, the
# clock pin of the sequencer landed 40 um from a corner, and the trunk from
# there added about 60 ps to every clock latency, which came back as hold
# buffers on every input.
set die    [[ord::get_db_block] getDieArea]
set dbu    [[ord::get_db_tech] getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]

set_io_pin_constraint -pin_names clk -region bottom:[expr {$middle - 1.0}]-[expr {$middle + 1.0}]
