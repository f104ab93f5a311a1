// =============================================================================
// osd_model_dpi.svh : DPI-C imports of the reference model
// =============================================================================

// -----------------------------------------------------------------------------
// Model set-up and bursts
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_model_init(
  input int p,
  input int unsigned seed
);
import "DPI-C" function void osd_model_set_floor(input real rms_lsb);
import "DPI-C" function int osd_model_add_burst(
  input longint start_sample,
  input real frac,
  input int length,
  input int fmt,
  input real esn0_db,
  input real power_db,
  input real freq_hz,
  input real linewidth_hz,
  input real dgd_sym,
  input real pdl_db,
  input real cd_ps_nm,
  input int unsigned burst_seed
);

// -----------------------------------------------------------------------------
// Channel options, given before the burst's first sample is drawn
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_model_set_jones(
  input int  h,
  input real a_re,
  input real a_im,
  input real b_re,
  input real b_im
);
import "DPI-C" function void osd_model_set_mode(
  input int h,
  input int mode
);
import "DPI-C" function void osd_model_truncate(
  input int h,
  input int symbols
);
import "DPI-C" function void osd_model_set_step(
  input int  h,
  input int  symbol,
  input real step_db
);
import "DPI-C" function void osd_model_set_rotation(
  input int  h,
  input real rad_per_s
);

// -----------------------------------------------------------------------------
// ADC samples, transmitted bits, truth and predictions
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_model_adc(
  input longint t,
  output bit [1023:0] xi,
  output bit [1023:0] xq,
  output bit [1023:0] yi,
  output bit [1023:0] yq
);
import "DPI-C" function int osd_model_bit(
  input int h,
  input int pol,
  input int n,
  input int b
);
import "DPI-C" function real osd_model_true(
  input int h,
  input int what
);
import "DPI-C" function int osd_model_precomp(
  input real cd_ps_nm,
  input int  k,
  input int  part
);
import "DPI-C" function int osd_model_gd_coef(input real cd_ps_nm);
import "DPI-C" function int osd_model_predict_lock(input int h);

// -----------------------------------------------------------------------------
// Additions beyond the fixed set
// -----------------------------------------------------------------------------
import "DPI-C" function void osd_model_set_skew(
  input int  lane,
  input real samples
);
import "DPI-C" function void osd_model_set_dc(
  input int  lane,
  input real lsb
);
import "DPI-C" function void osd_model_set_psp(
  input int  h,
  input real s1,
  input real s2,
  input real s3
);
import "DPI-C" function real osd_model_estimate(
  input int h,
  input int what
);
import "DPI-C" function void osd_model_set_qam_cfg(input int unsigned word);
import "DPI-C" function int osd_model_pmd_table(
  input int entry,
  input int what
);
import "DPI-C" function int osd_model_pmd_tap(
  input int  a_re,
  input int  a_im,
  input int  b_re,
  input int  b_im,
  input int  confident,
  input int  pmd_tau,
  input int  p1,
  input int  p2,
  input int  p3,
  input int  pmd_weak,
  input real cd_ps_nm,
  input int  minus,
  input int  f,
  input int  k,
  input int  part
);
import "DPI-C" function void osd_model_set_dd_enable(input int enable);
import "DPI-C" function void osd_model_set_stored_offset(
  input int h,
  input int valid
);
