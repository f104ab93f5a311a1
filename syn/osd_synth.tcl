# =============================================================================
# osd_synth.tcl : Yosys synthesis to the ASAP7 standard cells
# =============================================================================

yosys -import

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
if {[info exists ::env(OSD_ABC_FAST)] && $::env(OSD_ABC_FAST) ne ""} {
  lappend abc_args -fast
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

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The lane loops of the carrier frame sync pass slang's default unroll limit
# of 4,000 at P = 64, so the limit is raised.
set no_prune [expr {[info exists ::env(OSD_PROC_NOPRUNE)] && $::env(OSD_PROC_NOPRUNE) ne ""}]
set proc_args [expr {$no_prune ? "--no-proc" : ""}]
read_slang -D SYNTHESIS -D OSD_RAM_MACROS --ignore-assertions --keep-hierarchy \
  --unroll-limit 1000000 {*}$proc_args -f $flist {*}$bb_args --top $read_top -G P=$p
setattr -unset init
if {$unit ne ""} {
  set inst "u_[string range $unit 4 end]"
  hierarchy -top "$unit\$osd_top.$inst"
  yosys rename "$unit\$osd_top.$inst" $unit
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
# proc_prune is left out on request (OSD_PROC_NOPRUNE), because it ran for
# most of an hour on osd_top at P = 64. The opt passes of synth remove the
# assignments it would have pruned.
if {$no_prune} {
  proc_clean
  proc_rmdead
  proc_init
  proc_arst
  proc_rom
  proc_mux
  proc_dlatch
  proc_dff
  proc_memwr
  proc_clean
  opt_expr -keepdc
}
synth -top $top -flatten -run :fine
synth -top $top -run fine: -noabc

# register names for the timing reports
yosys rename -wire -suffix _reg t:\$_*DFF*
opt -purge

dfflibmap -liberty $dff_lib {*}$du_args
opt
setundef -zero

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

abc {*}$abc_args {*}$lib_args {*}$du_args -constr $out_dir/abc.constr -D $period
splitnets
opt_clean -purge

# unit modules under their own names
foreach {mod kept} $units {
  yosys rename $mod $kept
  chtype -map $mod $kept
}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out_dir/stat.txt stat {*}$lib_args
tee -o $out_dir/check.txt check
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
