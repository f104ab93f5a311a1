# =============================================================================
# osd_sta.tcl : OpenSTA timing of a netlist or of one hierarchy level
# =============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set started [clock milliseconds]
proc step {name} {
  puts [format "osd_sta: %s after %.1f s" $name [expr {([clock milliseconds] - $::started) / 1000.0}]]
}

set top        $::env(OSD_TOP)
set out_dir    $::env(OSD_OUT)
set libs       [concat $::env(OSD_LIBS) $::env(OSD_MACRO_LIBS)]
set paths      $::env(OSD_PATHS)
set netlist    $::env(OSD_NETLIST)
set level      [env_or OSD_LEVEL unit]
set model      [env_or OSD_MODEL ""]
set models_max [env_or OSD_MODELS_MAX ""]
set models_min [env_or OSD_MODELS_MIN ""]

foreach lib $libs {
  read_liberty $lib
}

# Models of the submodules, with separate delays for setup and hold
foreach lib $models_max {
  read_liberty -max $lib
}
foreach lib $models_min {
  read_liberty -min $lib
}

foreach file $netlist {
  read_verilog $file
}
link_design $top
step linked

# -----------------------------------------------------------------------------
# Submodule ports on one net
# -----------------------------------------------------------------------------
# Ports of a submodule that share one net inside it, an output repeated on
# another output or an input passed straight out, are separate pins of its
# model, each of which would see only its own loads. Their nets are joined
# here, so that the real driver sees every load, and the repeated pin is left
# open.
proc move_pins {from to except} {
  foreach pin [sta::net_pins $from] {
    if {$pin ne $except} {
      disconnect_pin $from $pin
      connect_pin $to $pin
    }
  }
}

proc join_ports {instance primary repeat} {
  set primary_pin [sta::Instance_find_pin $instance $primary]
  set repeat_pin [sta::Instance_find_pin $instance $repeat]
  set repeat_net [sta::Pin_net $repeat_pin]
  set primary_net [sta::Pin_net $primary_pin]
  if {$repeat_net eq "NULL" || $repeat_net eq $primary_net} {
    return
  }
  if {$primary_net eq "NULL"} {
    disconnect_pin $repeat_net $repeat_pin
    connect_pin $repeat_net $primary_pin
  } else {
    move_pins $repeat_net $primary_net $repeat_pin
    disconnect_pin $repeat_net $repeat_pin
    if {[llength [sta::net_pins $repeat_net]] > 0} {
      puts "Error: [get_full_name $instance] pins $primary and $repeat not joined"
    }
  }
}

foreach alias_file [env_or OSD_ALIASES ""] {
  set file [open $alias_file]
  while {[gets $file line] >= 0} {
    lassign [split $line \t] cell primary repeat
    foreach instance [get_cells -quiet -filter "ref_name == $cell" *] {
      join_ports $instance $primary $repeat
    }
  }
  close $file
}

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------
# The port commands of the SDC are held back until the model is written. A
# driving cell cannot be removed once it is set, and in a model it would add
# its delay to every input arc, although the level above times the real
# driver. A module below a unit never gets them, because its ports are not
# the chip's ports.
set port_commands {set_input_delay set_output_delay set_driving_cell set_load}
set held {}
foreach command $port_commands {
  rename $command osd_sdc_$command
  proc $command {args} "lappend ::held \[linsert \$args 0 $command\]"
}
source $::env(OSD_SDC)
foreach command $port_commands {
  rename $command {}
  rename osd_sdc_$command $command
}

proc apply_port_commands {} {
  foreach command $::held {
    {*}$command
  }
}

set clocks  [all_clocks]
set ins     [all_inputs -no_clocks]
set outs    [all_outputs]

# -----------------------------------------------------------------------------
# Timing model
# -----------------------------------------------------------------------------
# write_timing_model gives each output arc its longest delay over both input
# edges. That would let a short path pass a hold check and makes a path
# through several models take the worse edge at each of them. The shortest
# and longest delays of each arc and pair of edges are therefore written
# beside the model, and the setup and hold models are made from them.
proc write_arcs {file from from_edge args} {
  set arcs {}
  foreach edge {rise fall} {
    foreach end [find_timing_paths -path_delay min_max -unconstrained \
                   -group_path_count 100000000 -endpoint_path_count 1 \
                   -${edge}_to [all_outputs] {*}$args] {
      set port [get_full_name [get_property $end endpoint]]
      set arrival [get_property [lindex [get_property $end points] end] arrival]
      dict set arcs [list $port $edge] [$end min_max] $arrival
    }
  }
  dict for {key delays} $arcs {
    if {[dict size $delays] == 2} {
      lassign $key port edge
      puts $file [join [list arc $from $from_edge $port $edge \
        [format %.5f [dict get $delays min]] [format %.5f [dict get $delays max]]] \t]
    }
  }
}

# The model gives each port one capacitance, the largest. The smallest is
# written beside it for the hold model.
proc write_loads {file ports} {
  set scene [lindex [sta::find_scenes_matching *] 0]
  foreach port $ports {
    set net [sta::Term_net [sta::Pin_term [sta::get_port_pin $port]]]
    if {$net eq "NULL"} {
      continue
    }
    set line [list load [get_full_name $port]]
    foreach delay {min max} {
      lappend line [format %.5f [expr {[sta::Net_pin_capacitance $net $scene $delay] * 1e15}]]
    }
    puts $file [join $line \t]
  }
}

# ports that share a net, an input first, constants left out
proc tied {net} {
  foreach pin [sta::net_driver_pins $net] {
    if {![sta::Pin_is_top_level_port $pin]
        && [string match TIE* [get_property [sta::Pin_instance $pin] ref_name]]} {
      return 1
    }
  }
  return 0
}

proc write_aliases {file_name cell ports} {
  set nets {}
  foreach port $ports {
    set net [sta::Term_net [sta::Pin_term [sta::get_port_pin $port]]]
    if {$net ne "NULL" && ![tied $net]} {
      dict lappend nets $net $port
    }
  }
  set file [open $file_name w]
  dict for {net group} $nets {
    if {[llength $group] < 2} {
      continue
    }
    set primary [lindex $group 0]
    foreach port $group {
      if {[get_property $port direction] eq "input"} {
        set primary $port
        break
      }
    }
    foreach port $group {
      if {$port ne $primary} {
        puts $file [join [list $cell [get_full_name $primary] [get_full_name $port]] \t]
      }
    }
  }
  close $file
}

# inputs with a combinational arc in the written model
proc combinational_inputs {lib_file} {
  set inputs {}
  set file [open $lib_file]
  set related ""
  while {[gets $file line] >= 0} {
    if {[regexp {related_pin : "(.*)";} $line -> pin]} {
      set related $pin
    } elseif {[regexp {timing_type : combinational;} $line]} {
      dict set inputs $related 1
    }
  }
  close $file
  return [dict keys $inputs]
}

# Each model is written at several input slews (OSD_MODEL_SLEWS), which
# become the transition axis of its input arcs.
if {$model ne ""} {
  if {[llength $clocks] > 0} {
    set clock [lindex $clocks 0]
  } else {
    set clock [create_clock -name osd_virtual -period 2500]
  }
  set index 0
  foreach slew [env_or OSD_MODEL_SLEWS 0] {
    set name ${model}_$index
    if {[llength $ins] > 0} {
      set_input_transition $slew $ins
    }
    write_timing_model -library_name [file tail $model] -cell_name $top $name.lib
    step "model at $slew ps"

    set file [open $name.shift w]
    if {$index == 0} {
      write_loads $file [concat $ins $outs]
      write_aliases $model.alias $top [concat $ins $outs]
    }
    if {$index == 0 && [llength $clocks] > 0} {
      write_arcs $file clock rise -from $clocks
    }
    foreach port [combinational_inputs $name.lib] {
      set pins [get_ports $port]
      set_input_delay 0 -clock $clock $pins
      foreach edge {rise fall} {
        write_arcs $file $port $edge -${edge}_from $pins
      }
      unset_input_delay -clock $clock $pins
    }
    close $file
    step "arcs at $slew ps"
    incr index
  }
  if {[llength $ins] > 0} {
    set_input_transition 0 $ins
  }
}

if {$level ne "module"} {
  apply_port_commands
}

# Reset is buffered only at placement, so the unplaced netlist times data
# pins alone.
set_false_path -from [get_ports -quiet rst]

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
# Instances of submodule models count as registers.
set regs [all_registers]
foreach lib $models_max {
  foreach cell [get_lib_cells -quiet [file rootname [file tail $lib]]/*] {
    set regs [concat $regs [get_cells -quiet -filter "ref_name == [get_name $cell]" *]]
  }
}
group_path -name reg2reg -from $regs -to $regs
group_path -name in2reg -from $ins -to $regs
group_path -name reg2out -from $regs -to $outs
group_path -name in2out -from $ins -to $outs

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $out_dir/paths_max.txt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 0 > $out_dir/paths_min.txt

proc worst_path {delay} {
  set ends [find_timing_paths -path_delay $delay -group_path_count 1 -endpoint_path_count 1 \
    -sort_by_slack]
  if {[llength $ends] == 0} {
    return "none none none"
  }
  set end [lindex $ends 0]
  return [format "%.0f %s %s" [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

set summary [open $out_dir/summary.txt w]
puts $summary "design $top"
puts $summary "wns [sta::format_time [sta::worst_slack_cmd max] 0]"
puts $summary "tns [sta::format_time [sta::total_negative_slack_cmd max] 0]"
puts $summary "hold_wns [sta::format_time [sta::worst_slack_cmd min] 0]"
puts $summary "setup_path [worst_path max]"
puts $summary "hold_path [worst_path min]"
foreach group {reg2reg in2reg reg2out in2out} {
  set ends [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    set slack [get_property [lindex $ends 0] slack]
    puts $summary "$group [format %.0f $slack]"
  }
}
close $summary
step reported
