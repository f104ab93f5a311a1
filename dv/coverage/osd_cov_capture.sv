// =============================================================================
// osd_cov_capture.sv : capture buffer selection cover points
// =============================================================================

module osd_cov_capture (
    input logic       clk,
    input logic       rst,
    input logic       arm,
    input logic       cancel,
    input logic [1:0] arm_mode,
    input logic [1:0] mode,
    input logic [2:0] state,
    input logic       capture_start,
    input logic       beat_end,
    input logic       last_row,
    input logic       fill,
    input logic       fill_match,
    input logic       status_match,
    input logic       read
);

  localparam logic [2:0] CAP_ARMED = 3'd1;
  localparam logic [2:0] CAP_CAPTURING = 3'd2;
  localparam logic [2:0] CAP_PENDING = 3'd3;
  localparam logic [2:0] CAP_FILLED = 3'd4;

  // ---------------------------------------------------------------------------
  // Selections armed, started and filled
  // ---------------------------------------------------------------------------
  covergroup cg_cap_arm @(posedge clk iff (arm && !cancel && !rst));
    cp_mode: coverpoint arm_mode {
      bins next = {0}; bins onu = {1}; bins tag = {2}; bins status = {3};
    }
  endgroup

  covergroup cg_cap_start @(posedge clk iff (capture_start && !arm && !cancel && !rst));
    cp_mode: coverpoint mode {bins next = {0}; bins onu = {1}; bins tag = {2}; bins status = {3};}
  endgroup

  covergroup cg_cap_filled
      @(posedge clk iff (state == CAP_PENDING && fill && fill_match && status_match && !arm
                         && !cancel && !rst));
    cp_mode: coverpoint mode {bins next = {0}; bins onu = {1}; bins tag = {2}; bins status = {3};}
  endgroup

  cg_cap_arm    u_arm = new;
  cg_cap_start  u_start = new;
  cg_cap_filled u_filled = new;

  // ---------------------------------------------------------------------------
  // Special cases
  // ---------------------------------------------------------------------------
  c_status_rearm :
  cover property (@(posedge clk) disable iff (rst)
    state == CAP_PENDING && fill && fill_match && !status_match && !arm && !cancel);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst) state == CAP_CAPTURING && last_row && !beat_end);

  c_cancel_capturing :
  cover property (@(posedge clk) disable iff (rst) cancel && state == CAP_CAPTURING);

  c_arm_filled :
  cover property (@(posedge clk) disable iff (rst) arm && state == CAP_FILLED);

  c_read_filled :
  cover property (@(posedge clk) disable iff (rst) read && state == CAP_FILLED);

endmodule

bind osd_monitor_capture osd_cov_capture u_cov_capture (
    .clk          (clk),
    .rst          (rst),
    .arm          (mreg.cap_arm),
    .cancel       (mreg.cap_cancel),
    .arm_mode     (mreg.cap_mode),
    .mode         (mode),
    .state        (state),
    .capture_start(start),
    .beat_end     (beat_end),
    .last_row     (last_row),
    .fill         (fill),
    .fill_match   (fill_slot == slot),
    .status_match (mode != 2'd3 || fill_status == code),
    .read         (mreg.cap_read)
);
