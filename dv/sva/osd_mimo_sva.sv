// =============================================================================
// osd_mimo_sva.sv : equalizer latency, sideband and epoch assertions
// =============================================================================

module osd_mimo_sva
  import osd_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  in_valid,
    input osd_sb_t               in_sb,
    input logic                  taps_load,
    input logic    [EPOCH_W-1:0] taps_epoch,
    input logic                  out_valid,
    input osd_sb_t               out_sb
);

  // epoch of the taps that meet the input cycle now on the port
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

  // sideband travels with its data, epoch aside
  osd_sb_t in_plain;
  osd_sb_t out_plain;

  always_comb begin
    in_plain        = in_sb;
    in_plain.epoch  = '0;
    out_plain       = out_sb;
    out_plain.epoch = '0;
  end

  a_sb_latency :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && settled[LAT_MIMO] |-> out_plain == $past(
      in_plain, LAT_MIMO
  ));

  // epoch stamped from the taps in use
  a_epoch_stamp :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && settled[LAT_MIMO] |-> out_sb.epoch == $past(
      epoch_now, LAT_MIMO
  ));

endmodule
