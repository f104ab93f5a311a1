// =============================================================================
// osd_model_knobs.svh : DPI-C imports of the stimulus knobs
// =============================================================================

// -----------------------------------------------------------------------------
// Set-up and bursts
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_knobs_init(
  input int          p,
  input int unsigned seed,
  input real         floor_rms
);
import "DPI-C" function int osd_knobs_add_burst(
  input longint      start_sample,
  input real         frac,
  input int          length,
  input real         esn0_db,
  input real         power_db,
  input real         freq_hz,
  input real         linewidth_hz,
  input real         dgd_sym,
  input real         cd_ps_nm,
  input int unsigned burst_seed
);

// -----------------------------------------------------------------------------
// Options, given before the burst's first sample is drawn
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_knobs_set_jones(
  input int  h,
  input real a_re,
  input real a_im,
  input real b_re,
  input real b_im
);
import "DPI-C" function void osd_knobs_set_psp(
  input int  h,
  input real s1,
  input real s2,
  input real s3
);
import "DPI-C" function void osd_knobs_scramble(
  input int h,
  input int first,
  input int count
);
import "DPI-C" function void osd_knobs_degenerate(
  input int h,
  input int first,
  input int count,
  input int mode
);
import "DPI-C" function void osd_knobs_lead_in(
  input int  h,
  input int  samples,
  input real level_db
);
import "DPI-C" function void osd_knobs_dim(
  input int  h,
  input int  samples,
  input real atten_db
);
import "DPI-C" function void osd_knobs_turn_psp(
  input int  h,
  input real s1,
  input real s2,
  input real s3,
  input int  first,
  input int  last
);

// -----------------------------------------------------------------------------
// ADC lanes, bits, truth and predictions
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_knobs_adc(
  input longint        t,
  inout bit [1023:0]   xi,
  inout bit [1023:0]   xq,
  inout bit [1023:0]   yi,
  inout bit [1023:0]   yq
);
import "DPI-C" function int osd_knobs_bit(
  input int h,
  input int pol,
  input int n,
  input int b
);
import "DPI-C" function real osd_knobs_true(
  input int h,
  input int what
);
import "DPI-C" function int osd_knobs_predict(
  input int h,
  input int what
);
