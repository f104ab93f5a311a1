# =============================================================================
# osd_split.tcl : elaborate osd_top and write each unit as RTLIL
# =============================================================================

yosys -import

set p       $::env(OSD_P)
set flist   $::env(OSD_FLIST)
set out_dir $::env(OSD_OUT)
set macros  $::env(OSD_MACRO_LIBS)
set units   $::env(OSD_UNITS)

# -----------------------------------------------------------------------------
# Elaboration without process lowering
# -----------------------------------------------------------------------------
# Processes stay unlowered here, because lowering them for all of osd_top at
# P = 64 ran out of memory. Each unit lowers its own in its synthesis run.
# Instance caching is off by default in read_slang. It is switched on, so
# that instances with the same parameters share one module, and each lane
# module is converted and mapped once.
set bb_args {}
foreach lib $macros {
  read_liberty -lib $lib
  lappend bb_args --blackboxed-module [file rootname [file tail $lib]]
}
read_slang -D SYNTHESIS -D OSD_RAM_MACROS --ignore-assertions --keep-hierarchy \
  --disable-instance-caching=false --unroll-limit 1000000 --no-proc -f $flist {*}$bb_args --top osd_top -G P=$p
hierarchy -top osd_top
log "osd_split: elaborated"

# -----------------------------------------------------------------------------
# One file per unit, its module and every module below it
# -----------------------------------------------------------------------------
foreach unit $units {
  set inst "u_[string range $unit 4 end]"
  select -set tree "${unit}\$osd_top.${inst}"
  set count 0
  while {[set now [llength [split [tee -q -s result.string select -list-mod @tree] "\n"]]] != $count} {
    set count $now
    select -set tree @tree %s
  }
  select @tree A:blackbox %d
  write_rtlil -selected $out_dir/$unit.il
  log "osd_split: $unit written"
}

select -none
select osd_top
write_rtlil -selected $out_dir/osd_top.il
select -clear
