// =============================================================================
// osd_det_if.sv : detector power and burst gain between front end and sequencer
// =============================================================================

interface osd_det_if #(
    parameter int P = 64
);
  import osd_pkg::*;

  localparam int NSB = P / SUBBLOCK_SYMS;
  localparam int LANEW = $clog2(2 * P);

  // sub-block power of the cycle on the front-end output bus
  logic                         pwr_valid;
  logic [   NSB-1:0][PWR_W-1:0] sub_power;

  // burst gain measurement
  logic                         agc_start;  // with the t0 cycle on the bus
  logic [ LANEW-1:0]            agc_lane;  // first sample of the burst in that cycle
  logic                         agc_done;
  logic [GAIN_W-1:0]            agc_gain;
  logic [ PWR_W-1:0]            agc_power;  // mean sub-block power measured

  modport fe(
      output pwr_valid,
      output sub_power,
      input agc_start,
      input agc_lane,
      output agc_done,
      output agc_gain,
      output agc_power
  );
  modport seq(
      input pwr_valid,
      input sub_power,
      output agc_start,
      output agc_lane,
      input agc_done,
      input agc_gain,
      input agc_power
  );
endinterface
