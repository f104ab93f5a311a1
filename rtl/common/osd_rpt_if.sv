// =============================================================================
// osd_rpt_if.sv : report slot reservation and fill
// =============================================================================

interface osd_rpt_if;
  import osd_pkg::*;

  // reservation in grant order
  logic                         rsv_valid;
  logic                         rsv_ready;
  logic        [RPT_SLOT_W-1:0] rsv_slot;  // slot the next reservation takes

  // fill from the sequencer (reports without data)
  logic                         seq_valid;
  logic                         seq_ready;
  logic        [RPT_SLOT_W-1:0] seq_slot;
  osd_report_t                  seq_report;

  // fill from the monitor (received bursts)
  logic                         mon_valid;
  logic                         mon_ready;
  logic        [RPT_SLOT_W-1:0] mon_slot;
  osd_report_t                  mon_report;

  modport queue(
      input rsv_valid,
      output rsv_ready,
      output rsv_slot,
      input seq_valid,
      output seq_ready,
      input seq_slot,
      input seq_report,
      input mon_valid,
      output mon_ready,
      input mon_slot,
      input mon_report
  );
  modport seq(
      output rsv_valid,
      input rsv_ready,
      input rsv_slot,
      output seq_valid,
      input seq_ready,
      output seq_slot,
      output seq_report
  );
  modport mon(output mon_valid, input mon_ready, output mon_slot, output mon_report);
endinterface
