# =============================================================================
# osd_lane_blackbox.tcl : lane black boxes without parameters
# =============================================================================

# OpenROAD does not read parameter values on a macro instance, so they are
# removed from every lane black box. The lane block is laid out once with
# one set of values, so every instance of it must carry the same values.
foreach lane [env_var_or_empty SYNTH_BLACKBOXES] {
  set cells [tee -q -s result.string select -list t:$lane]
  if { [llength $cells] == 0 } {
    error "no instance of the lane block $lane"
  }

  set first ""
  foreach cell $cells {
    set text [tee -q -s result.string dump $cell]
    set values [lsort [regexp -all -inline -line {^\s*parameter \\\S+ .*$} $text]]
    if { $first eq "" } {
      set first $values
    } elseif { $values ne $first } {
      error "instances of $lane differ in their parameters ($cell)"
    }
  }

  set unset_args {}
  foreach line $first {
    regexp {parameter \\(\S+)} $line -> name
    lappend unset_args -unset $name
  }
  if { [llength $unset_args] > 0 } {
    setparam {*}$unset_args t:$lane
  }
  puts "lane block $lane: [llength $cells] instances"
}
