// =============================================================================
// osd_tap_estimate.sv : handover seed and payload estimates of a burst
// =============================================================================

module osd_tap_estimate (
    input  logic                                                     clk,
    input  logic                                                     rst,
           osd_handover_if.snk                                       hov,
           osd_reseed_if.snk                                         reseed,
    output logic                                                     hov_valid,
    output logic                                                     fmt_next,
    output logic signed        [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] hov_seed,
    output logic signed        [1:0][1:0][1:0][osd_pkg::JONES_W-1:0] source
);

  import osd_pkg::*;
  import osd_tap_arith_pkg::*;

  // ---------------------------------------------------------------------------
  // Handover and payload estimates
  // ---------------------------------------------------------------------------
  logic    [EPOCH_W-1:0] hov_epoch_q;
  logic                  hov_fmt_q;
  matrix_t               seed0_q;
  logic                  rs_valid_q;
  logic    [EPOCH_W-1:0] rs_epoch_q;
  matrix_t               rs_seed_q;
  logic                  burst_known_q;
  logic    [EPOCH_W-1:0] burst_epoch_q;
  logic                  est_valid_q;
  matrix_t               est_seed_q;
  logic                  next_valid_q;
  logic    [EPOCH_W-1:0] next_epoch_q;
  matrix_t               next_seed_q;

  always_ff @(posedge clk) begin
    if (hov.acq.confident) begin
      hov_seed <= seed_matrix(hov.acq.a_re, hov.acq.a_im, hov.acq.b_re, hov.acq.b_im);
    end else begin
      hov_seed <= seed_matrix(JONES_ONE, '0, '0, '0);
    end
    hov_epoch_q <= hov.sb.epoch;
    hov_fmt_q   <= hov.sb.fmt;
    rs_seed_q   <= seed_matrix(reseed.a_re, reseed.a_im, reseed.b_re, reseed.b_im);
    rs_epoch_q  <= reseed.epoch;
    if (hov_valid) begin
      seed0_q  <= hov_seed;
      fmt_next <= hov_fmt_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hov_valid  <= 1'b0;
      rs_valid_q <= 1'b0;
    end else begin
      hov_valid  <= hov.valid;
      rs_valid_q <= reseed.valid && reseed.confident;
    end
  end

  // An estimate that names a burst not yet in the equalizer waits in the
  // next slot, because the live stream leads the equalizer by the delay line.
  logic [EPOCH_W-1:0] cur_epoch;
  logic               cur_known;

  assign cur_epoch = hov_valid ? hov_epoch_q : burst_epoch_q;
  assign cur_known = hov_valid || burst_known_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_known_q <= 1'b0;
      est_valid_q   <= 1'b0;
      next_valid_q  <= 1'b0;
    end else begin
      if (hov_valid) begin
        burst_known_q <= 1'b1;
        burst_epoch_q <= hov_epoch_q;
        if (next_valid_q && next_epoch_q == hov_epoch_q) begin
          est_valid_q  <= 1'b1;
          est_seed_q   <= next_seed_q;
          next_valid_q <= 1'b0;
        end else begin
          est_valid_q <= 1'b0;
        end
      end
      if (rs_valid_q) begin
        if (cur_known && rs_epoch_q == cur_epoch) begin
          est_valid_q <= 1'b1;
          est_seed_q  <= rs_seed_q;
        end else begin
          next_valid_q <= 1'b1;
          next_epoch_q <= rs_epoch_q;
          next_seed_q  <= rs_seed_q;
        end
      end
    end
  end

  assign source = est_valid_q ? est_seed_q : seed0_q;

endmodule
