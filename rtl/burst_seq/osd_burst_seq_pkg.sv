// =============================================================================
// osd_burst_seq_pkg.sv : burst sequencer internal records
// =============================================================================

package osd_burst_seq_pkg;
  import osd_pkg::*;

  localparam int SEQ_W = 3;  // burst sequence number, wider than the event queue

  // ---------------------------------------------------------------------------
  // Queued valid grant
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ONU_W-1:0]      onu;
    logic [TAG_W-1:0]      tag;
    logic [TIME_W-1:0]     win_start;
    logic [TIME_W-1:0]     win_end;    // win_start + win_width
    logic [LEN_W-1:0]      length;
    logic                  fmt;
    logic [RPT_SLOT_W-1:0] slot;
  } osd_bs_grant_t;

  // ---------------------------------------------------------------------------
  // Report fill without data
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RPT_SLOT_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
    logic [ONU_W-1:0]      onu;
    logic                  fmt;
    logic [3:0]            status;
    logic [2:0]            invalid;
    logic                  collision;
  } osd_bs_fill_t;

  // ---------------------------------------------------------------------------
  // Received burst, from the match to the end of its window on the delay line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [EPOCH_W-1:0]    epoch;        // live epoch, for re-seed matching
    logic                  ctx;
    logic [TIME_W-1:0]     wc0;          // live cycle of window cycle 0
    logic [TIME_W-1:0]     t_detect;
    logic [ONU_W-1:0]      onu;
    logic [TAG_W-1:0]      tag;
    logic [LEN_W-1:0]      length;
    logic                  fmt;
    logic [RPT_SLOT_W-1:0] slot;
    logic [DSAMP_W-1:0]    det_sample;
    logic                  trunc;        // power lost before the granted end
    logic [TIME_W-1:0]     trunc_cycle;  // live cycle holding the placed loss
    logic                  trunc_early;  // loss placed before the gain window ended
    logic                  collision;
  } osd_bs_event_t;

  // ---------------------------------------------------------------------------
  // Acquisition context fields, shared by the contexts and the handover register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic [ONU_W-1:0]          onu;
    logic [GAIN_W-1:0]         gain_ctx;
    logic [GAIN_W-1:0]         gain_meas;
    logic                      gain_meas_valid;
    logic [PHASE_W-1:0]        clk_ctx;
    logic                      clk_ctx_valid;
    logic [PHASE_W-1:0]        clk_phase;
    logic                      clk_done;
    logic                      clk_fallback;
    logic                      pmd_done;
    logic [PMD_TAU_W-1:0]      pmd_tau;
    logic signed [JONES_W-1:0] pmd_p1;
    logic signed [JONES_W-1:0] pmd_p2;
    logic signed [JONES_W-1:0] pmd_p3;
    logic                      pmd_weak;
    logic signed [FREQ_W-1:0]  freq;
    logic                      freq_valid;
    logic signed [FREQ_W-1:0]  offset;           // stored offset for the seed
    logic                      offset_valid;
    logic                      stk_done;
    logic signed [JONES_W-1:0] a_re;
    logic signed [JONES_W-1:0] a_im;
    logic signed [JONES_W-1:0] b_re;
    logic signed [JONES_W-1:0] b_im;
    logic                      confident;
    logic [15:0]               conf_ratio;
    logic signed [15:0]        pdl;
  } osd_bs_acq_t;

  // ---------------------------------------------------------------------------
  // Snapshot store port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic en;
    logic we;
    logic addr;
  } osd_bs_snap_t;

endpackage
