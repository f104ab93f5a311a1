// =============================================================================
// osd_stat_if.sv : live status for the register file
// =============================================================================

interface osd_stat_if;
  import osd_pkg::*;

  logic [     4:0] grant_level;  // grants waiting for their window
  logic [NCTX-1:0] ctx_busy;
  logic            burst_live;  // a burst window is on the live bus
  logic            detect;  // pulse per placed start
  logic            unmatched;  // pulse per start that matched no grant

  modport seq(
      output grant_level,
      output ctx_busy,
      output burst_live,
      output detect,
      output unmatched
  );
  modport reg_side(
      input grant_level,
      input ctx_busy,
      input burst_live,
      input detect,
      input unmatched
  );
endinterface
