// =============================================================================
// osd_demapper_sva.sv : LLR beat framing and latency assertions
// =============================================================================

module osd_demapper_sva
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic            clk,
    input logic            rst,
    input logic            in_valid,
    input logic [   P-1:0] in_sym_valid,
    input logic            in_beat_first,
    input logic            in_beat_last,
    input logic            llr_tvalid,
    input logic            llr_tlast,
    input logic [2*P+17:0] llr_tuser,
    input logic [40*P-1:0] llr_tdata
);

  localparam int FIRST_BIT = 2 * P + 17;
  localparam int FMT_BIT = 2 * P + 16;
  localparam int PILOT_LSB = P;

  // slots 2 and 3 carry only 16QAM data symbols
  logic upper_clear;

  always_comb begin
    upper_clear = 1'b1;
    for (int s = 0; s < 2 * P; s++) begin
      if (!llr_tuser[FMT_BIT] || llr_tuser[PILOT_LSB+(s%P)]) begin
        if (llr_tdata[LLR_W*(LLR_BITS*s+2)+:2*LLR_W] != '0) begin
          upper_clear = 1'b0;
        end
      end
    end
  end

  logic               burst_open;
  logic [LAT_DEMAP:0] settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_open <= 1'b0;
      settled    <= '0;
    end else begin
      if (llr_tvalid) begin
        burst_open <= !llr_tlast;
      end
      settled <= {settled[LAT_DEMAP-1:0], 1'b1};
    end
  end

  // payload beats from the carrier hold a payload symbol
  a_first_has_symbol :
  assert property (@(posedge clk) disable iff (rst)
    in_valid && in_beat_first |-> in_sym_valid != '0);

  a_last_has_symbol :
  assert property (@(posedge clk) disable iff (rst)
    in_valid && in_beat_last |-> in_sym_valid != '0);

  // output framing
  a_tlast_with_tvalid :
  assert property (@(posedge clk) disable iff (rst) llr_tlast |-> llr_tvalid);

  a_first_opens :
  assert property (@(posedge clk) disable iff (rst)
    llr_tvalid && !burst_open |-> llr_tuser[FIRST_BIT]);

  a_first_once :
  assert property (@(posedge clk) disable iff (rst)
    llr_tvalid && burst_open |-> !llr_tuser[FIRST_BIT]);

  a_upper_slots_zero :
  assert property (@(posedge clk) disable iff (rst) llr_tvalid |-> upper_clear);

  a_idle_user :
  assert property (@(posedge clk) disable iff (rst) !llr_tvalid |-> llr_tuser == '0);

  a_idle_data :
  assert property (@(posedge clk) disable iff (rst) !llr_tvalid |-> llr_tdata == '0);

  // fixed latency
  a_beat_latency :
  assert property (@(posedge clk) disable iff (rst) settled[LAT_DEMAP] && llr_tvalid |-> $past(
      in_valid, LAT_DEMAP
  ) && $past(
      in_beat_first, LAT_DEMAP
  ) == llr_tuser[FIRST_BIT] && $past(
      in_beat_last, LAT_DEMAP
  ) == llr_tlast);

endmodule
