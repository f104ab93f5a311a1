// =============================================================================
// osd_car_pkg.sv : carrier recovery stages, windows and helpers
// =============================================================================

package osd_car_pkg;
  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sub-blocks, windows and formats
  // ---------------------------------------------------------------------------
  localparam int SUB_SYMS = 4;  // symbols per phase sub-block
  localparam int SYNC_RANGE = 18;  // offsets each side of the placed start
  localparam int SYNC_CANDS = 2 * SYNC_RANGE + 1;
  localparam int SYNC_LAST = 19;  // last window cycle correlated
  localparam int EST_FIRST = T_NCO_VALID;  // quadrant and noise window
  localparam int EST_LAST = T_NCO_VALID + 3;
  localparam int OFF_BIAS = 2;  // offsets carry q0 + 2
  localparam int OFF_W = 8;
  localparam int PRE_W = 20;  // running sum of fourth powers
  localparam int COS_W = 14;  // sine and cosine, 1.0 = 4096
  localparam int COS_FRAC = 12;
  localparam int QPSK_AMP = 362;  // 1 / sqrt(2) in the symbol format
  localparam int LOCK_NOISE = 4096;  // noise power for lock, U4.12

  // ---------------------------------------------------------------------------
  // Pipeline stages, cycles after the input
  // ---------------------------------------------------------------------------
  localparam int S_SYNC_DR = 2;
  localparam int S_NOISE = 10;
  localparam int S_QUAD = 18;
  localparam int S_PHASE = 19;
  localparam int S_DEROT = 20;
  localparam int S_ERR = 25;
  localparam int S_OUT = LAT_CARRIER;
  localparam int S_LAST = S_ERR;

  // ---------------------------------------------------------------------------
  // Burst control carried down the pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               live;        // window cycle, extended to the payload end
    logic               first;       // window cycle 0
    logic               trunc;       // sticky from the first truncated cycle
    logic [CYC_W-1:0]   cycle;
    logic [LEN_W-1:0]   length;
    logic [DSAMP_W-1:0] det_sample;
  } osd_car_ctl_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // register stages of a balanced adder tree over n inputs, two levels each
  function automatic int tree_lat(int n);
    int levels;
    levels = $clog2(n);
    return (levels < 2) ? 1 : (levels + 1) / 2;
  endfunction

  // quarter-turn index of a QPSK symbol from its bits (b0 in-phase sign)
  function automatic logic [1:0] qpsk_quadrant(logic [1:0] bits);
    return {bits[1], bits[0] ^ bits[1]};
  endfunction

endpackage
