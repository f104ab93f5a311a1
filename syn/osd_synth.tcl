# =============================================================================
# osd_synth.tcl : Yosys synthesis to the ASAP7 standard cells
# =============================================================================

yosys -import
source [file join [file dirname [info script]] osd_proc.tcl]

set top      $::env(OSD_TOP)
set p        $::env(OSD_P)
set flist    $::env(OSD_FLIST)
set out_dir  $::env(OSD_OUT)
set libs     $::env(OSD_LIBS)
set dff_lib  $::env(OSD_DFF_LIB)
set macros   $::env(OSD_MACRO_LIBS)
set period   $::env(OSD_PERIOD)
set abc_args {}
if {[info exists ::env(OSD_ABC_SCRIPT)] && $::env(OSD_ABC_SCRIPT) ne ""} {
  set abc_args [list -script $::env(OSD_ABC_SCRIPT)]
}

# This Yosys has no abc -fast, so the short script is given here. It leaves
# out the fraig, scorr, dc2 and dch steps of the default script, which take
# most of the ABC time on a unit of a million cells.
if {[info exists ::env(OSD_ABC_FAST)] && $::env(OSD_ABC_FAST) ne ""} {
  set abc_args [list -script "+strash;dretime;&get,-n;&nf,{D};&put;buffer;upsize,{D};dnsize,{D};stime,-p"]
}

# A unit is cut out of the elaborated osd_top, which gives its interface
# ports flat names, and is then synthesized as its own top.
set unit ""
if {[info exists ::env(OSD_UNIT)]} {
  set unit $::env(OSD_UNIT)
}
set read_top [expr {$unit ne "" ? "osd_top" : $top}]

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Cells and macros as black boxes
# -----------------------------------------------------------------------------
set lib_args {}
foreach lib [concat $libs $macros] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
  lappend lib_args -liberty $lib
}

set bb_args {}
foreach lib $macros {
  lappend bb_args --blackboxed-module [file rootname [file tail $lib]]
}

set du_args {}
foreach cell $dont_use {
  lappend du_args -dont_use $cell
}

set hier [expr {[info exists ::env(OSD_HIER)] && $::env(OSD_HIER) ne ""}]

# -----------------------------------------------------------------------------
# Hierarchical mapping, one module at a time
# -----------------------------------------------------------------------------
# Each module is taken from RTL to cells before the next one starts, so only
# one module is held as generic gates at a time. Nothing is optimized across
# module ports.
proc map_module {mod} {
  global dff_lib du_args abc_args lib_args out_dir period

  set start [clock seconds]
  opt_expr $mod
  opt_clean $mod
  opt -nodffe -nosdff $mod
  fsm $mod
  opt $mod
  wreduce $mod
  peepopt $mod
  opt_clean $mod
  alumacc $mod
  share $mod
  opt $mod
  memory -nomap $mod
  opt_clean $mod

  opt -fast -full $mod
  memory_map $mod
  opt -full $mod
  techmap $mod
  opt -fast $mod

  yosys rename -wire -suffix _reg "$mod/t:\$_*DFF*"
  opt -purge $mod
  dfflibmap -liberty $dff_lib {*}$du_args $mod
  opt $mod
  setundef -zero $mod

  abc {*}$abc_args {*}$lib_args {*}$du_args -constr $out_dir/abc.constr -D $period $mod
  splitnets $mod
  opt_clean -purge $mod
  log "osd_synth: $mod mapped in [expr {[clock seconds] - $start}] s"
}

# With OSD_FLATTEN_BELOW set, only the direct submodules of the top keep their
# own module, and everything under them is flattened into them. ABC then sees
# the nets that cross the lower ports, but a shared lane module is mapped once
# per copy.
proc map_hier {top} {
  hierarchy -check -top $top
  if {[info exists ::env(OSD_FLATTEN_BELOW)] && $::env(OSD_FLATTEN_BELOW) ne ""} {
    foreach mod [split [tee -q -s result.string select -list-mod $top %M] "\n"] {
      set mod [string trim $mod]
      if {$mod ne ""} {
        setattr -mod -set keep_hierarchy 1 $mod
      }
    }
    flatten
    hierarchy -check -top $top
  }
  set mods [split [tee -q -s result.string select -list-mod *] "\n"]
  foreach mod $mods {
    set mod [string trim $mod]
    if {$mod ne ""} {
      map_module $mod
    }
  }
  hierarchy -check -top $top
}

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The lane loops of the carrier frame sync pass slang's default unroll limit
# of 4,000 at P = 64, so the limit is raised.
# A unit written by osd_split.tcl (OSD_RTLIL) is read with its processes
# still to be lowered.
set rtlil [expr {[info exists ::env(OSD_RTLIL)] ? $::env(OSD_RTLIL) : ""}]
set no_prune [expr {$rtlil ne "" || ([info exists ::env(OSD_PROC_NOPRUNE)] && $::env(OSD_PROC_NOPRUNE) ne "")}]
set proc_args [expr {$no_prune ? "--no-proc" : ""}]
if {$rtlil ne ""} {
  read_rtlil $rtlil
} else {
  read_slang -D SYNTHESIS -D OSD_RAM_MACROS --ignore-assertions --keep-hierarchy \
    --disable-instance-caching=false --unroll-limit 1000000 {*}$proc_args -f $flist \
    {*}$bb_args --top $read_top -G P=$p
}
setattr -unset init
if {$unit ne ""} {
  set inst "u_[string range $unit 4 end]"
  hierarchy -top "$unit\$osd_top.$inst"
  yosys rename "$unit\$osd_top.$inst" $unit

  # A module that the unit shares with another unit is named after its first
  # instance, which lies in the other unit. It is renamed after this unit, so
  # that the unit netlists can be linked without two modules of one name.
  set own "\$osd_top.$inst."
  foreach mod [split [tee -q -s result.string select -list-mod =* =A:blackbox %d] "\n"] {
    set mod [string trim $mod]
    if {$mod ne "" && $mod ne $unit && [string first $own $mod] < 0} {
      yosys rename $mod "$mod\$$unit"
      chtype -map $mod "$mod\$$unit"
    }
  }
}
hierarchy -check -top $top

# Units directly below the top keep their own module, under the unit name,
# so that each can be timed and placed on its own. A unit synthesized as its
# own top is flattened.
set units {}
set unit_mods {}
if {$top eq "osd_top"} {
  set unit_mods [split [tee -q -s result.string select -list-mod =*] "\n"]
}
foreach mod $unit_mods {
  set mod [string trim $mod]
  if {[regexp "^(osd_\\w+)\\\$${top}\\.u_\\w+\$" $mod -> kept]} {
    setattr -mod -set keep_hierarchy 1 $mod
    lappend units $mod $kept
  }
}

# -----------------------------------------------------------------------------
# Generic synthesis, then cells
# -----------------------------------------------------------------------------
# proc_prune is left out on request (OSD_PROC_NOPRUNE) and for a unit read as
# RTLIL.
if {$no_prune} {
  osd_proc_noprune
}

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

if {$hier} {
  map_hier $top
} else {
  synth -top $top -flatten -run :fine
  synth -top $top -run fine: -noabc

  # register names for the timing reports
  yosys rename -wire -suffix _reg t:\$_*DFF*
  opt -purge

  dfflibmap -liberty $dff_lib {*}$du_args
  opt
  setundef -zero

  abc {*}$abc_args {*}$lib_args {*}$du_args -constr $out_dir/abc.constr -D $period
  splitnets
  opt_clean -purge
}

# unit modules under their own names
foreach {mod kept} $units {
  yosys rename $mod $kept
  chtype -map $mod $kept
}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
set stat_args [expr {$hier ? [list -top $top] : {}}]
tee -o $out_dir/stat.txt stat {*}$lib_args {*}$stat_args
tee -o $out_dir/check.txt check
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
