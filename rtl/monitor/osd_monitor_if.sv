// =============================================================================
// osd_monitor_if.sv : monitor registers and capture buffer access
// =============================================================================

interface osd_monitor_if;
  import osd_pkg::*;

  // full-width acquisition frequency, valid with rpt.mon_valid
  logic signed [FREQ_W-1:0] freq_acq;

  // capture settings, arm and cancel are one-cycle pulses
  logic                     cap_arm;
  logic                     cap_cancel;
  logic        [       1:0] cap_mode;
  logic        [       7:0] cap_match;
  logic        [       3:0] cap_code;

  // capture state
  logic        [       2:0] cap_state;
  logic        [      10:0] cap_count;  // symbols per polarization
  logic        [ TAG_W-1:0] cap_tag;
  logic        [ ONU_W-1:0] cap_onu;
  logic        [       3:0] cap_status;

  // capture read, data two cycles after the request
  logic                     cap_read;
  logic        [      10:0] cap_index;
  logic        [      31:0] cap_rdata;

  modport mon(
      output freq_acq,
      input cap_arm,
      input cap_cancel,
      input cap_mode,
      input cap_match,
      input cap_code,
      output cap_state,
      output cap_count,
      output cap_tag,
      output cap_onu,
      output cap_status,
      input cap_read,
      input cap_index,
      output cap_rdata
  );
  modport reg_side(
      input freq_acq,
      output cap_arm,
      output cap_cancel,
      output cap_mode,
      output cap_match,
      output cap_code,
      input cap_state,
      input cap_count,
      input cap_tag,
      input cap_onu,
      input cap_status,
      output cap_read,
      output cap_index,
      input cap_rdata
  );
endinterface
