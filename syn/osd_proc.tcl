# =============================================================================
# osd_proc.tcl : process lowering without proc_prune
# =============================================================================

# proc_prune ran for most of an hour on osd_top at P = 64, so it is left out.
# The opt passes that follow remove the assignments it would have pruned.
proc osd_proc_noprune {} {
  yosys proc_clean
  yosys proc_rmdead
  yosys proc_init
  yosys proc_arst
  yosys proc_rom
  yosys proc_mux
  yosys proc_dlatch
  yosys proc_dff
  yosys proc_memwr
  yosys proc_clean
  yosys opt_expr -keepdc
}
