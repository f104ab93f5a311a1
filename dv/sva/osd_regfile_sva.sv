// =============================================================================
// osd_regfile_sva.sv : register file and report queue assertions
// =============================================================================

module osd_regfile_sva
  import osd_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  rsv_valid,
    input logic                  rsv_ready,
    input logic [RPT_SLOT_W-1:0] rsv_slot,
    input logic                  seq_valid,
    input logic [RPT_SLOT_W-1:0] seq_slot,
    input logic                  mon_valid,
    input logic [RPT_SLOT_W-1:0] mon_slot,
    input logic                  tvalid,
    input logic                  tready,
    input logic [          63:0] tdata,
    input logic                  tlast,
    input logic                  cap_read
);

  // shadow of reserved and filled slots
  logic [ RPT_SLOTS-1:0] reserved;
  logic [ RPT_SLOTS-1:0] filled;
  logic [RPT_SLOT_W-1:0] head;

  always_ff @(posedge clk) begin
    if (rst) begin
      reserved <= '0;
      filled   <= '0;
      head     <= '0;
    end else begin
      if (rsv_valid && rsv_ready) begin
        reserved[rsv_slot] <= 1'b1;
      end
      if (seq_valid) begin
        filled[seq_slot] <= 1'b1;
      end
      if (mon_valid) begin
        filled[mon_slot] <= 1'b1;
      end
      if (tvalid && tready && tlast) begin
        reserved[head] <= 1'b0;
        filled[head]   <= 1'b0;
        head           <= head + 1'b1;
      end
    end
  end

  // fills land in reserved, unfilled slots
  a_seq_fill_reserved :
  assert property (@(posedge clk) disable iff (rst)
    seq_valid |-> reserved[seq_slot] && !filled[seq_slot]);
  a_mon_fill_reserved :
  assert property (@(posedge clk) disable iff (rst)
    mon_valid |-> reserved[mon_slot] && !filled[mon_slot]);
  a_fill_distinct :
  assert property (@(posedge clk) disable iff (rst)
    seq_valid && mon_valid |-> seq_slot != mon_slot);

  // only filled reports leave, and the stream holds while stalled
  a_send_filled :
  assert property (@(posedge clk) disable iff (rst) tvalid |-> filled[head]);
  a_hold_valid :
  assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  // no transfer completes in reset
  a_reset_idle :
  assert property (@(posedge clk) rst |-> !pready && !tvalid && !rsv_ready);
  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (rst) pready |-> psel && penable);

  // capture reads complete after two wait states
  a_cap_read_wait :
  assert property (@(posedge clk) disable iff (rst) cap_read |-> !pready ##1 !pready ##1 pready);

endmodule
