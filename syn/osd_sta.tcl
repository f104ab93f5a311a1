# =============================================================================
# osd_sta.tcl : OpenSTA timing of a synthesized netlist
# =============================================================================

set top     $::env(OSD_TOP)
set out_dir $::env(OSD_OUT)
set libs    [concat $::env(OSD_LIBS) $::env(OSD_MACRO_LIBS)]
set paths   $::env(OSD_PATHS)
set netlist $::env(OSD_NETLIST)

foreach lib $libs {
  read_liberty $lib
}
foreach file $netlist {
  read_verilog $file
}
link_design $top

source $::env(OSD_SDC)

# Reset is buffered only at placement, so the unplaced netlist times data
# pins alone.
set_false_path -from [get_ports rst]

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
set regs [all_registers]
set ins  [all_inputs -no_clocks]
group_path -name reg2reg -from $regs -to $regs
group_path -name in2reg -from $ins -to $regs
group_path -name reg2out -from $regs -to [all_outputs]
group_path -name in2out -from $ins -to [all_outputs]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $out_dir/paths_max.txt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 0 > $out_dir/paths_min.txt

set summary [open $out_dir/summary.txt w]
puts $summary "design $top"
puts $summary "wns [sta::format_time [sta::worst_slack_cmd max] 0]"
puts $summary "tns [sta::format_time [sta::total_negative_slack_cmd max] 0]"
puts $summary "hold_wns [sta::format_time [sta::worst_slack_cmd min] 0]"
foreach group {reg2reg in2reg reg2out in2out} {
  set ends [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    set slack [get_property [lindex $ends 0] slack]
    puts $summary "$group [format %.0f $slack]"
  }
}
close $summary
