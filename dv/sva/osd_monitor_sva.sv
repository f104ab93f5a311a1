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
    input logic wb_valid,
    input logic dgd_busy,
    input logic [15:0] report_dgd,
    input logic [2:0] cap_state,
    input logic [10:0] cap_count,
    input logic cap_read
);

  localparam int RESET_AGE_W = 2;

  logic [RESET_AGE_W-1:0] reset_age;

  osd_reset_age #(
      .AGE_W(RESET_AGE_W)
  ) u_reset_age (
      .clk(clk),
      .rst(rst),
      .age(reset_age)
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

  // write-back follows its fill, which a reset in between drops
  a_wb_after_fill :
  assert property (@(posedge clk) disable iff (rst) wb_valid |-> reset_age != '0 && $past(
      mon_valid && mon_ready
  ));

  // DGD ready before the fill, and within one symbol
  a_fill_after_dgd :
  assert property (@(posedge clk) disable iff (rst) mon_valid |-> !dgd_busy);
  a_dgd_range :
  assert property (@(posedge clk) disable iff (rst) mon_valid |-> report_dgd <= 16'd4096);

  // capture state and count
  a_cap_state_legal :
  assert property (@(posedge clk) disable iff (rst) cap_state <= 3'd4);
  a_cap_count_range :
  assert property (@(posedge clk) disable iff (rst) cap_count <= 11'd1024);
  a_cap_idle_empty :
  assert property (@(posedge clk) disable iff (rst) cap_state <= 3'd1 |-> cap_count == '0);
  a_cap_read_filled :
  assert property (@(posedge clk) disable iff (rst) cap_read |-> cap_state == 3'd4);

endmodule
