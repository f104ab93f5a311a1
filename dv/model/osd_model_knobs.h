// =============================================================================
// osd_model_knobs.h : stimulus knobs beyond the reference model
// =============================================================================

#ifndef OSD_MODEL_KNOBS_H
#define OSD_MODEL_KNOBS_H

#include "svdpi.h"

// -----------------------------------------------------------------------------
// Set-up and bursts, handles of their own
// -----------------------------------------------------------------------------
void osd_knobs_init(int p, unsigned int seed, double floor_rms);
int  osd_knobs_add_burst(long long start_sample, double frac, int length, double esn0_db, double power_db,
                         double freq_hz, double linewidth_hz, double dgd_sym, double cd_ps_nm,
                         unsigned int burst_seed);

// -----------------------------------------------------------------------------
// Options, given before the burst's first sample is drawn
// -----------------------------------------------------------------------------
void osd_knobs_set_jones(int h, double a_re, double a_im, double b_re, double b_im);
void osd_knobs_set_psp(int h, double s1, double s2, double s3);
void osd_knobs_scramble(int h, int first, int count);
void osd_knobs_degenerate(int h, int first, int count, int mode);
void osd_knobs_lead_in(int h, int samples, double level_db);
void osd_knobs_dim(int h, int samples, double atten_db);
void osd_knobs_turn_psp(int h, double s1, double s2, double s3, int first, int last);

// -----------------------------------------------------------------------------
// ADC lanes, bits, truth and predictions
// -----------------------------------------------------------------------------
void   osd_knobs_adc(long long t, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq);
int    osd_knobs_bit(int h, int pol, int n, int b);
double osd_knobs_true(int h, int what);
int    osd_knobs_predict(int h, int what);

#endif
