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
  localparam int SYNC_LAT = 15;  // cycles from the input to the sync decision
  localparam int SYNC_CLEAR_SHIFT = 1;  // best at least twice the runner-up
  localparam int OFF_BIAS = 2;  // offsets carry q0 + 2
  localparam int OFF_W = 8;
  localparam int PRE_W = 20;  // running sum of fourth powers
  localparam int COS_W = 14;  // sine and cosine, 1.0 = 4096
  localparam int COS_FRAC = 12;
  localparam int THETA_W = PHASE_W - 2;  // raw phase, a quarter turn
  localparam int QPSK_AMP = 362;  // 1 / sqrt(2) in the symbol format
  localparam int QAM_INNER = 162;  // 1 / sqrt(10)
  localparam int QAM_OUTER = 486;  // 3 / sqrt(10)
  localparam int QAM_EDGE = 324;  // decision threshold between the two
  localparam int LOCK_NOISE = 4096;  // noise power for lock, U4.12

  // ---------------------------------------------------------------------------
  // Blind phase search
  // ---------------------------------------------------------------------------
  localparam int TEST_PHASES = 16;  // steps of 1/64 turn over a quarter turn
  localparam int TEST_W = 4;
  localparam int TEST_FRAC = 8;  // test rotation constants, 1.0 = 256
  localparam int DIST_W = 8;  // distance per component, saturated
  localparam int SQUARE_W = 2 * DIST_W;
  localparam int METRIC_SHIFT = 4;  // sub-block metric sums

  // ---------------------------------------------------------------------------
  // Pipeline stages, cycles after the input
  // ---------------------------------------------------------------------------
  localparam int S_SYNC_DR = 2;
  localparam int S_CLASS = 3;  // symbol classes enter the search
  localparam int S_ANGLE = 16;  // raw phase of either source
  localparam int S_RAW = S_ANGLE + 1;  // symbols meet the raw phase
  localparam int S_QUAD = 18;
  localparam int S_PHASE = 19;
  localparam int S_DEROT = 20;
  localparam int S_ERR = S_ANGLE + 5;  // decision-directed errors
  localparam int S_OUT = LAT_CARRIER;
  localparam int S_LAST = S_OUT;

  // ---------------------------------------------------------------------------
  // Quadrant and noise window
  // ---------------------------------------------------------------------------
  // The window starts with the NCO estimate and ends where the quadrant can
  // still reach the beat of window cycle T_PAYLOAD - 1. The noise tap sits as
  // late as the LLR scale allows, so that frame sync has decided by then.
  localparam int QUAD_LAT = 7;  // quadrant tap to decision, P = 64
  localparam int SCALE_LAT = 17;  // noise tap to LLR scale, P = 64
  localparam int EST_FIRST = T_NCO_VALID;
  localparam int EST_END = T_PAYLOAD - 1 + S_OUT - 1 - S_QUAD - QUAD_LAT;
  localparam int EST_CYCLES = (EST_END - EST_FIRST >= 3) ? 4 : (EST_END - EST_FIRST >= 1) ? 2 : 1;
  localparam int EST_LAST = EST_FIRST + EST_CYCLES - 1;
  localparam int S_NOISE = T_PAYLOAD - 1 + S_OUT - 1 - SCALE_LAT - EST_LAST;

  // ---------------------------------------------------------------------------
  // Burst control carried down the pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               live;        // window cycle, extended to the payload end
    logic               first;       // window cycle 0
    logic               trunc;       // sticky from the first truncated cycle
    logic               fmt;         // 16QAM payload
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

  // A product sum with COS_FRAC fraction bits, rounded or floored and
  // saturated to the symbol format. The sum must fit LIMIT_W bits.
  localparam int LIMIT_W = 32;

  function automatic logic [SYM_W-1:0] sym_limit(logic signed [LIMIT_W-1:0] value, logic round);
    logic signed [LIMIT_W-1:0] s;
    s = (value + (round ? LIMIT_W'(2 ** (COS_FRAC - 1)) : LIMIT_W'(0))) >>> COS_FRAC;
    if (s > LIMIT_W'(2 ** (SYM_W - 1) - 1)) begin
      return SYM_W'(2 ** (SYM_W - 1) - 1);
    end else if (s < -LIMIT_W'(2 ** (SYM_W - 1) - 1)) begin
      return SYM_W'(-(2 ** (SYM_W - 1) - 1));
    end
    return s[SYM_W-1:0];
  endfunction

  // quarter-turn index of a QPSK symbol from its bits (b0 in-phase sign)
  function automatic logic [1:0] qpsk_quadrant(logic [1:0] bits);
    return {bits[1], bits[0] ^ bits[1]};
  endfunction

endpackage
