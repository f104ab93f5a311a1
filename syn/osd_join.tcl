# =============================================================================
# osd_join.tcl : map the glue of osd_top around the unit netlists
# =============================================================================

yosys -import
source [file join [file dirname [info script]] osd_proc.tcl]

set out_dir $::env(OSD_OUT)
set libs    $::env(OSD_LIBS)
set macros  $::env(OSD_MACRO_LIBS)
set units   $::env(OSD_UNITS)
set period  $::env(OSD_PERIOD)
set dff_lib $::env(OSD_DFF_LIB)

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib [concat $libs $macros] {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
set du_args {}
foreach cell $dont_use {
  lappend du_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Top module with each unit as a black box under its own name
# -----------------------------------------------------------------------------
read_rtlil $::env(OSD_RTLIL)
foreach unit $units {
  set inst "u_[string range $unit 4 end]"
  chtype -map "${unit}\$osd_top.${inst}" $unit osd_top
}
hierarchy -top osd_top

osd_proc_noprune
opt -purge osd_top
techmap osd_top
opt -fast osd_top
dfflibmap -liberty $dff_lib {*}$du_args osd_top
opt osd_top
abc {*}$lib_args {*}$du_args -D $period osd_top
setundef -zero osd_top
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L osd_top
opt_clean -purge osd_top

tee -o $out_dir/stat_top.txt stat {*}$lib_args osd_top
write_verilog -noattr -noexpr -nohex -nodec -selected $out_dir/osd_top.v
