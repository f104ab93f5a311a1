// =============================================================================
// osd_pkg.sv : shared widths, formats, types and codes
// =============================================================================

package osd_pkg;

  // ---------------------------------------------------------------------------
  // Sample and coefficient formats
  // ---------------------------------------------------------------------------
  localparam int ADC_W = 8;  // ADC code, signed
  localparam int FE_W = 10;  // front-end sample, signed, LSB = ADC LSB / 4
  localparam int SMP_W = 12;  // gained sample, signed, 1.0 = 2**SMP_FRAC
  localparam int SMP_FRAC = 9;
  localparam int SYM_W = 12;  // symbol, signed, 1.0 = 2**SYM_FRAC
  localparam int SYM_FRAC = 9;
  localparam int TAP_W = 16;  // equalizer tap, signed, 1.0 = 2**TAP_FRAC
  localparam int TAP_FRAC = 13;
  localparam int JONES_W = 16;  // Jones seed element, signed, 1.0 = 2**JONES_FRAC
  localparam int JONES_FRAC = 14;
  localparam int GAIN_W = 16;  // burst gain, unsigned, 1.0 = 2**GAIN_FRAC
  localparam int GAIN_FRAC = 11;
  localparam int PHASE_W = 16;  // phase or clock phase, unsigned turns
  localparam int FREQ_W = 20;  // frequency, signed turns per symbol, LSB 2**-22
  localparam int FREQ_FRAC = 22;
  localparam int LLR_W = 5;  // LLR, signed, saturated
  localparam int LLR_BITS = 4;  // LLR slots per symbol
  localparam int NTAPS = 9;  // half-symbol-spaced taps per filter
  localparam int NFILT = 4;  // butterfly filters xx, xy, yx, yy
  localparam int PWR_W = 24;  // sub-block power, unsigned
  localparam int PMD_TAU_W = 8;  // DGD, unsigned symbols, 0 to half a symbol
  localparam int PMD_TAU_FRAC = 8;

  // ---------------------------------------------------------------------------
  // Burst, grant and time base
  // ---------------------------------------------------------------------------
  localparam int TIME_W = 32;
  localparam int ONU_W = 8;
  localparam int TAG_W = 8;
  localparam int LEN_W = 12;
  localparam int WIN_W = 16;
  localparam int CYC_W = 13;  // cycle index inside a burst window
  localparam int DSAMP_W = 9;  // detected start, samples from window cycle 0
  localparam int EPOCH_W = 4;
  localparam int PRE_CYCLES = 32;
  localparam int DELAY_CYCLES = 160;
  localparam int GUARD_MIN = 32;
  localparam int LEN_MIN = 48;
  localparam int LEN_MAX = 4095;
  localparam int PLACE_TOL = 16;  // symbols
  localparam int GRANT_LEAD = 16;  // cycles between acceptance and window
  localparam int PILOT_PERIOD = 64;  // payload symbols per pilot
  localparam int SUBBLOCK_SYMS = 8;  // symbols per detector sub-block
  localparam int NCTX = 2;
  localparam int NONU = 256;
  localparam int GRANT_W = 96;
  localparam int GRANT_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // Stage latencies in cycles, fixed in every build
  // ---------------------------------------------------------------------------
  localparam int LAT_FE = 8;  // ADC port to front-end output bus
  localparam int LAT_TIMING = 13;  // delay-line output to Farrow output
  localparam int LAT_MIMO = 9;
  localparam int LAT_NCO = 5;
  localparam int LAT_CARRIER = 24;
  localparam int LAT_DEMAP = 5;  // demapper input to LLR port
  localparam int LAT_TOTAL   = LAT_FE + DELAY_CYCLES + LAT_TIMING + LAT_MIMO
                               + LAT_NCO + LAT_CARRIER + LAT_DEMAP;

  // ---------------------------------------------------------------------------
  // Acquisition timeline, cycles after t0 on the front-end output bus
  // ---------------------------------------------------------------------------
  localparam int T_JOB_START = 2;  // start pulse, first window cycle
  localparam int T_AGC_LAST = 5;
  localparam int T_AGC_DONE = 16;
  localparam int T_STK_LAST = 16;
  localparam int T_CLK_LAST = 30;
  localparam int T_CLK_DONE = 40;
  localparam int T_PMD_DONE = 70;
  localparam int T_STK_DONE = 150;
  localparam int T_FRQ_FIRST = 1;  // preamble window cycles at the equalizer
  localparam int T_FRQ_LAST = 7;
  localparam int T_NCO_VALID = 28;
  localparam int T_PAYLOAD = 32;

  // ---------------------------------------------------------------------------
  // Half-symbol trial, cycles after t0 unless stated
  // ---------------------------------------------------------------------------
  localparam int T_SNAP_FIRST = 4;  // first live cycle kept in the snapshot
  localparam int T_TRIAL_PREPARE = 128;  // trial.prepare, rotation pair requested
  localparam int SNAP_CYCLES = 2;  // live cycles per snapshot
  localparam int T_TRIAL_START = 136;  // trial.start, trial taps built
  localparam int T_SNAP_INTERP = 137;  // snapshot on the delay-line bus
  localparam int T_TRIAL_SEED = 151;  // trial.seed_valid, full seeds built
  localparam int TRIAL_LOAD_LAT = 16;  // trial.start to the shift 0 load
  localparam int TRIAL_LOAD_GAP = 2;  // shift 0 load to the shift h load
  localparam int TRIAL_CYCLES = 2 * SNAP_CYCLES;  // replay cycles, both halves
  localparam int T_TRIAL_DECIDE = 169;  // trial.decided
  localparam int TRIAL_HOLD = 8;  // cycles a decision waits for window cycle 0
  localparam int HOV_SEED_LAT = 13;  // hov.valid to the handover seed load

  // ---------------------------------------------------------------------------
  // Report queue
  // ---------------------------------------------------------------------------
  localparam int RPT_SLOTS = 16;
  localparam int RPT_SLOT_W = 4;
  localparam int RPT_BEATS = 4;
  localparam int RPT_W = 64 * RPT_BEATS;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;

  // ---------------------------------------------------------------------------
  // Formats and report status codes
  // ---------------------------------------------------------------------------
  typedef enum logic {
    FMT_QPSK  = 1'b0,
    FMT_16QAM = 1'b1
  } osd_fmt_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_EARLY     = 4'd1,
    ST_MISSED    = 4'd2,
    ST_TRUNCATED = 4'd3,
    ST_COLLISION = 4'd4,
    ST_INVALID   = 4'd5,
    ST_SYNC_FAIL = 4'd6,
    ST_LOW_CONF  = 4'd7
  } osd_status_e;

  typedef enum logic [2:0] {
    INV_NONE    = 3'd0,
    INV_LENGTH  = 3'd1,
    INV_FORMAT  = 3'd2,
    INV_WINDOW  = 3'd3,
    INV_LATE    = 3'd4,
    INV_OVERLAP = 3'd5
  } osd_invalid_e;

  // ---------------------------------------------------------------------------
  // Grant descriptor, as on the grant port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [18:0]       reserved;
    logic              fmt;
    logic [LEN_W-1:0]  length;
    logic [WIN_W-1:0]  win_width;
    logic [TIME_W-1:0] win_start;
    logic [TAG_W-1:0]  tag;
    logic [ONU_W-1:0]  onu;
  } osd_grant_t;

  // ---------------------------------------------------------------------------
  // Per-cycle sideband, travels with the main path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  active;      // cycle lies in a burst window
    logic                  first;       // window cycle 0
    logic                  last;        // last window cycle
    logic                  trunc;       // power lost, data from here is void
    logic                  collision;   // power step seen in the burst so far
    logic [CYC_W-1:0]      cycle;       // window cycle index
    logic [ONU_W-1:0]      onu;
    logic [TAG_W-1:0]      tag;
    logic [LEN_W-1:0]      length;
    logic                  fmt;
    logic [RPT_SLOT_W-1:0] slot;
    logic [DSAMP_W-1:0]    det_sample;  // detected start, samples from cycle 0
    logic [EPOCH_W-1:0]    epoch;
    logic                  trial;       // half-symbol trial cycle, never active
    logic signed [1:0]     shift;       // equalizer input shift, samples
  } osd_sb_t;

  // ---------------------------------------------------------------------------
  // Acquisition results handed over with window cycle 0
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GAIN_W-1:0]         gain;
    logic [PHASE_W-1:0]        clk_phase;         // symbol centre, turns of T
    logic                      clk_fallback;      // phase came from the context
    logic [PMD_TAU_W-1:0]      pmd_tau;           // DGD of the shift-0 reading
    logic signed [JONES_W-1:0] pmd_p1;            // slow principal state, unit Stokes
    logic signed [JONES_W-1:0] pmd_p2;
    logic signed [JONES_W-1:0] pmd_p3;
    logic                      pmd_weak;          // lines too weak, Omega = 0
    logic signed [JONES_W-1:0] a_re;
    logic signed [JONES_W-1:0] a_im;
    logic signed [JONES_W-1:0] b_re;
    logic signed [JONES_W-1:0] b_im;
    logic                      confident;
    logic [15:0]               conf_ratio;        // smallest / middle eigenvalue, U0.16
    logic signed [15:0]        pdl;               // dB, Q8.8
    logic signed [FREQ_W-1:0]  freq_prior;
    logic                      freq_prior_valid;
    logic                      collision;
    logic [TIME_W-1:0]         t_detect;          // time base at the ADC port
  } osd_acq_t;

  // ---------------------------------------------------------------------------
  // ONU context entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    logic signed [FREQ_W-1:0] freq;
    logic [PHASE_W-1:0]       clk_phase;
    logic [GAIN_W-1:0]        gain;
  } osd_ctx_t;

  localparam int CTX_W = $bits(osd_ctx_t);

  // ---------------------------------------------------------------------------
  // Report, four 64-bit beats, beat 0 in the low bits
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // beat 3
    logic [15:0]              dgd;
    logic signed [15:0]       pdl;
    logic signed [15:0]       snr;
    logic [15:0]              evm;
    // beat 2
    logic signed [11:0]       freq_acq;
    logic [15:0]              clk_phase;
    logic [15:0]              gain;
    logic signed [FREQ_W-1:0] freq;
    // beat 1
    logic [15:0]              conf_ratio;
    logic [15:0]              llr_beats;
    logic [TIME_W-1:0]        t_detect;
    // beat 0
    logic [5:0]               reserved0;
    logic [1:0]               pol_skew;
    logic [15:0]              slips;
    logic [7:0]               reseeds;
    logic [7:0]               flags;
    logic [2:0]               invalid;
    logic                     fmt;
    logic [3:0]               status;
    logic [ONU_W-1:0]         onu;
    logic [TAG_W-1:0]         tag;
  } osd_report_t;

  // report flag bits
  localparam int FLAG_LOCKED = 0;
  localparam int FLAG_LOW_CONF = 1;
  localparam int FLAG_CLK_FBK = 2;
  localparam int FLAG_TRUNC = 3;
  localparam int FLAG_COLLISION = 4;
  localparam int FLAG_SYNC_FAIL = 5;
  localparam int FLAG_SWAP = 6;
  localparam int FLAG_FREQ_PRI = 7;

  // ---------------------------------------------------------------------------
  // Control registers seen by the units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // front end
    logic rx_enable;
    logic dc_enable;
    logic iq_enable;
    logic [3:0] dc_shift;
    logic [3:0] iq_shift;
    logic signed [3:0][15:0] deskew;  // per lane, samples, Q0.15
    logic [GAIN_W-1:0] agc_target;  // target power, see spec
    // burst sequencer
    logic [PWR_W-1:0] det_on;  // sub-block power to declare a start
    logic [PWR_W-1:0] det_off;  // sub-block power to declare a loss
    logic [3:0] det_count;  // consecutive sub-blocks above det_on
    logic [7:0] loss_count;  // consecutive sub-blocks below det_off
    logic [3:0] step_shift;  // power step factor for collision
    // timing
    logic clk_track_enable;
    logic [15:0] clk_line_min;  // weak-line threshold
    logic [3:0] clk_track_shift;
    // Stokes estimator
    logic [15:0] conf_min;  // least middle / largest eigenvalue, U0.16
    logic [15:0] conf_power_min;  // least largest eigenvalue / mean s0^2, U0.16
    logic payload_stokes_enable;
    // frequency estimator and NCO
    logic freq_track_enable;
    logic freq_prior_enable;
    logic offset_seed_enable;  // seed and clock phase at the stored offset
    logic [3:0] freq_track_shift;
    // equalizer and tap update
    logic signed [NTAPS-1:0][1:0][TAP_W-1:0] precomp;  // [tap][re,im]
    logic [3:0] cma_shift;
    logic [3:0] dd_shift;
    logic dd_enable;
    logic reseed_enable;
    logic trial_enable;  // half-symbol trial
    logic [3:0] cma_fast_shift;  // CMA step over the first window cycles
    logic [3:0] cma_fast_cycles;  // window cycles at cma_fast_shift
    logic [15:0] singular_min;
    logic [15:0] diverge_max;
    // carrier recovery and demapper
    logic [15:0] sync_min;
    logic [3:0] vv_half;  // sliding window half-width, sub-blocks
    logic [3:0] freq_fb_shift;
    logic [2:0] slip_pilots;  // pilots that must agree on a slip
    logic [15:0] llr_scale_man;  // manual LLR scale, U8.8, when nonzero
    // DP-16QAM payload
    logic [3:0] rde_shift;  // radius-directed LMS step
    logic [3:0] dd16_shift;  // decision-directed LMS step on 16QAM
    logic [7:0] rde_cycles;  // payload cycles of radius-directed LMS
    logic [3:0] bps_half;  // blind phase search half-width, sub-blocks
    // group delay per unit offset, symbols per turn per symbol, Q3.12
    logic signed [15:0] gd_coef;
  } osd_cfg_t;

endpackage
