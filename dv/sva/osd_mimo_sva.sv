// =============================================================================
// osd_mimo_sva.sv : equalizer latency, sideband, epoch and shift assertions
// =============================================================================

module osd_mimo_sva
  import osd_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst,
    input logic                                            in_valid,
    input osd_sb_t                                         in_sb,
    input logic                                            taps_load,
    input logic        [EPOCH_W-1:0]                       taps_epoch,
    input logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] taps_re,
    input logic signed [  NFILT-1:0][NTAPS-1:0][TAP_W-1:0] use_re,
    input logic                                            trial_start,
    input logic                                            trial_decided,
    input logic signed [        1:0]                       trial_shift,
    input logic                                            out_valid,
    input osd_sb_t                                         out_sb
);

  // cycles from the input port to the window stage and on to the output
  localparam int WIN_STAGE = 2;
  localparam int WIN_TO_OUT = LAT_MIMO - WIN_STAGE;
  localparam int HIST = WIN_TO_OUT + TRIAL_HOLD;

  // a set loaded in cycle t serves the input cycle on the port in t - 2
  localparam int TAP_AHEAD = 2;

  // epoch of the newest set loaded up to now
  logic               loaded;
  logic [EPOCH_W-1:0] last_epoch;
  logic [EPOCH_W-1:0] epoch_now;
  logic [ LAT_MIMO:0] settled;

  assign epoch_now = taps_load ? taps_epoch : last_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      loaded     <= 1'b0;
      last_epoch <= '0;
      settled    <= '0;
    end else begin
      if (taps_load) begin
        loaded     <= 1'b1;
        last_epoch <= taps_epoch;
      end
      settled <= {settled[LAT_MIMO-1:0], loaded || taps_load};
    end
  end

  // fixed latency
  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) settled[LAT_MIMO] |-> out_valid == $past(
      in_valid, LAT_MIMO
  ));

  // sideband travels with its data, epoch and shift aside
  osd_sb_t in_plain;
  osd_sb_t out_plain;

  always_comb begin
    in_plain        = in_sb;
    in_plain.epoch  = '0;
    in_plain.shift  = '0;
    out_plain       = out_sb;
    out_plain.epoch = '0;
    out_plain.shift = '0;
  end

  a_sb_latency :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && settled[LAT_MIMO] |-> out_plain == $past(
      in_plain, LAT_MIMO
  ));

  // the use bank holds the set of the last load from the next cycle on
  a_tap_use :
  assert property (@(posedge clk) disable iff (rst) taps_load |=> use_re == $past(taps_re));

  // epoch stamped from the taps in use
  a_epoch_stamp :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && settled[LAT_MIMO] |-> out_sb.epoch == $past(
      epoch_now, LAT_MIMO - TAP_AHEAD
  ));

  // ---------------------------------------------------------------------------
  // Shift stamp
  // ---------------------------------------------------------------------------
  // Decision history, index d holds the decision of d cycles ago, and none
  // from before a reset. Window cycle 0 leaving now was in the window stage
  // WIN_TO_OUT cycles ago and takes the newest decision of the TRIAL_HOLD
  // cycles up to then.
  logic        [HIST:0]      dec_hist;
  logic signed [HIST:0][1:0] shift_hist;
  logic                      expect_pending;
  logic signed [   1:0]      expect_shift;
  logic                      window_seen;
  logic signed [   1:0]      window_shift;
  logic        [HIST:0]      rst_hist;

  always_ff @(posedge clk) begin
    if (rst) begin
      dec_hist <= '0;
    end else begin
      dec_hist <= {dec_hist[HIST-1:0], trial_decided};
    end
    shift_hist <= {shift_hist[HIST-1:0], trial_shift};
    rst_hist   <= {rst_hist[HIST-1:0], rst};
  end

  always_comb begin
    expect_pending = 1'b0;
    expect_shift   = '0;
    for (int j = TRIAL_HOLD - 1; j >= 0; j--) begin
      if (dec_hist[WIN_TO_OUT+j-1]) begin
        expect_pending = 1'b1;
        expect_shift   = shift_hist[WIN_TO_OUT+j-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_seen  <= 1'b0;
      window_shift <= '0;
    end else if (out_valid && out_sb.active && out_sb.first && !out_sb.trial) begin
      window_seen  <= 1'b1;
      window_shift <= out_sb.shift;
    end
  end

  a_trial_shift :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && settled[LAT_MIMO] && out_sb.trial |-> out_sb.shift == $past(
      in_sb.shift, LAT_MIMO
  ));

  a_idle_shift :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && !out_sb.trial && !out_sb.active |-> out_sb.shift == '0);

  a_window_first_shift :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && out_sb.first && !out_sb.trial && rst_hist == '0
    |-> out_sb.shift == (expect_pending ? expect_shift : 2'sd0));

  a_window_shift_held :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && !out_sb.first && !out_sb.trial && window_seen
    |-> out_sb.shift == window_shift);

  // ---------------------------------------------------------------------------
  // Decision ahead of the window
  // ---------------------------------------------------------------------------
  // A trial started up to START_TO_WINDOW cycles before window cycle 0 enters
  // the input has decided, at least DECIDE_MARGIN cycles before.
  localparam int START_TO_WINDOW = 40;
  localparam int DECIDE_MARGIN = 2;
  localparam int AGE_W = 6;

  logic             trial_open;
  logic [AGE_W-1:0] trial_age;

  osd_trial_watch #(
      .AGE_W(AGE_W)
  ) u_trial_watch (
      .clk    (clk),
      .rst    (rst),
      .start  (trial_start),
      .decided(trial_decided),
      .open   (trial_open),
      .age    (trial_age)
  );

  a_decided_before_window :
  assert property (@(posedge clk) disable iff (rst)
    in_valid && in_sb.active && in_sb.first && !in_sb.trial
    |-> !(trial_open && trial_age <= AGE_W'(START_TO_WINDOW))
        && !trial_decided && dec_hist[DECIDE_MARGIN-2:0] == '0);

  a_shift_range :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_sb.shift != -2'sd2);

  c_window_shifted :
  cover property (@(posedge clk) disable iff (rst)
    out_valid && out_sb.active && out_sb.first && out_sb.shift != '0);

endmodule
