# =============================================================================
# elab.tcl : Yosys structural checks on the elaborated design
# =============================================================================

set p     $::env(OSD_P)
set flist $::env(OSD_FLIST)

yosys read_slang -f $flist --top osd_top -G P=$p
yosys hierarchy -check -top osd_top
yosys proc
yosys flatten

# no latches and no initial values, which synthesis would drop
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -assert-none a:init

# The check pass is very slow on the raw equalizer netlist, where thousands of
# single-bit aliases remain after proc, so a fast opt runs first. It removes
# aliases and constants only, and never a driver conflict.
yosys opt -fast

# no loops, undriven or multiply driven nets
yosys scc -expect 0
yosys check -assert
yosys tee -o $::env(OSD_STAT) stat
