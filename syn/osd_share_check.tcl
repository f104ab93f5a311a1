# =============================================================================
# osd_share_check.tcl : shared instance modules proved against unshared ones
# =============================================================================

yosys -import

set top    $::env(OSD_TOP)
set flist  $::env(OSD_FLIST)
set params $::env(OSD_PARAMS)

# -----------------------------------------------------------------------------
# Both reads, flattened
# -----------------------------------------------------------------------------
foreach {name caching} {gold {} gate {--disable-instance-caching=false}} {
  read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy {*}$caching \
    -f $flist --top $top {*}$params
  hierarchy -top $top
  set mods [llength [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]]
  log "osd_share_check: $name $mods modules"
  yosys proc
  flatten
  memory
  opt_clean
  yosys rename $top $name
  tee -q -o $::env(OSD_OUT)/stat_$name.txt stat
  design -stash $name
}

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct
tee -o $::env(OSD_OUT)/status.txt equiv_status -assert
