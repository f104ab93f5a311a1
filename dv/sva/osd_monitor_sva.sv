// =============================================================================
// osd_monitor_sva.sv : monitor report and write-back assertions
// =============================================================================

module osd_monitor_sva
  import osd_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic hov_valid,
    input logic dem_valid,
    input logic dem_active,
    input logic dem_first,
    input logic dem_last,
    input logic mon_valid,
    input logic mon_ready,
    input logic wb_valid
);

  // bursts between window end and report fill
  logic [1:0] open_windows;
  logic [1:0] pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_windows <= '0;
      pending      <= '0;
    end else begin
      open_windows <= open_windows + 2'(hov_valid) - 2'(dem_valid && dem_active && dem_last);
      pending <= pending + 2'(dem_valid && dem_active && dem_last) - 2'(mon_valid && mon_ready);
    end
  end

  // one fill per window, and the next window ends after it
  a_one_fill :
  assert property (@(posedge clk) disable iff (rst) mon_valid |-> pending == 2'd1);
  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) pending <= 2'd1);
  a_window_has_record :
  assert property (@(posedge clk) disable iff (rst)
    dem_valid && dem_active && dem_first |-> open_windows != 2'd0 || hov_valid);

  // write-back follows its fill
  a_wb_after_fill :
  assert property (@(posedge clk) disable iff (rst) wb_valid |-> $past(mon_valid && mon_ready));

endmodule
