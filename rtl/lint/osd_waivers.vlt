// =============================================================================
// osd_waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================

`verilator_config

// The package defines every format constant of the block, and each build uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/osd_pkg.sv"

// Interfaces carry every field of their boundary, and a sink modport may read
// only some of them (for example the sideband fields a unit does not need).
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/osd_*_if.sv"

// Units name their control port cfg, and the struct inside the interface has
// the same name, so cfg.cfg.field reads naturally at every use.
lint_off -rule VARHIDDEN -file "*rtl/common/osd_cfg_if.sv"
