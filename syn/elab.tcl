# =============================================================================
# elab.tcl : Yosys structural checks on the elaborated design
# =============================================================================

set p     $::env(OSD_P)
set flist $::env(OSD_FLIST)

yosys read_slang -f $flist --top osd_top -G P=$p
yosys hierarchy -top osd_top
yosys proc
yosys flatten
yosys opt_clean

# no latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
# no initial values, which synthesis would drop
yosys select -assert-none a:init
# no loops, undriven or multiply driven nets
yosys check -assert
yosys stat
