# =============================================================================
# osd_pnr_signoff.tcl : slack per corner and unrouted nets after the route
# =============================================================================

set reports $::env(REPORTS_DIR)
set out [open $reports/6_osd_signoff.rpt w]

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check min_max delay} {setup -max max hold -min min} {
    puts $out [format "%-6s %-3s %12.2f" $check $corner [sta::worst_slack -corner $corner $min_max]]
    report_checks -corner $corner -path_delay $delay -group_path_count 5 \
      -fields {slew cap fanout} > $reports/6_osd_paths_${check}_${corner}.rpt
  }
}

# -----------------------------------------------------------------------------
# Signal nets without a wire
# -----------------------------------------------------------------------------
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $out "unrouted_net [$net getName]"
  }
}
puts $out "nets     $nets"
puts $out "unrouted $unrouted"
close $out
