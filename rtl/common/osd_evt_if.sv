// =============================================================================
// osd_evt_if.sv : per-burst events and estimates for the monitor
// =============================================================================

interface osd_evt_if;
  import osd_pkg::*;

  // carrier recovery
  logic                     car_sync_done;  // pulse, frame sync decided
  logic                     car_sync_ok;
  logic                     car_swap;  // X and Y were exchanged
  logic                     car_slip;  // pulse per corrected slip
  logic                     car_noise_valid;  // pulse
  logic        [      15:0] car_noise;  // noise power per symbol, U4.12
  logic                     car_locked;  // decision-directed lock
  logic        [       1:0] car_skew;  // polarization delayed by one symbol

  // tap update
  logic                     tap_reseed;  // pulse per re-seed
  logic                     tap_dd;  // decision-directed mode

  // frequency estimator
  logic                     frq_valid;  // pulse, estimate applied
  logic signed [FREQ_W-1:0] frq_value;  // NCO frequency now

  modport car(
      output car_sync_done,
      output car_sync_ok,
      output car_swap,
      output car_slip,
      output car_noise_valid,
      output car_noise,
      output car_locked,
      output car_skew
  );
  modport tap(output tap_reseed, output tap_dd);
  modport frq(output frq_valid, output frq_value);
  modport mon(
      input car_sync_done,
      input car_sync_ok,
      input car_swap,
      input car_slip,
      input car_noise_valid,
      input car_noise,
      input car_locked,
      input car_skew,
      input tap_reseed,
      input tap_dd,
      input frq_valid,
      input frq_value
  );
endinterface
