// =============================================================================
// osd_monitor_capture.sv : capture buffer of one selected burst
// =============================================================================

module osd_monitor_capture
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          beat_valid,
    input logic                                          beat_first,
    input logic                                          beat_end,
    input logic              [     ONU_W-1:0]            beat_onu,
    input logic              [     TAG_W-1:0]            beat_tag,
    input logic              [RPT_SLOT_W-1:0]            beat_slot,
    input logic              [         P-1:0][SYM_W-1:0] x_re,
    input logic              [         P-1:0][SYM_W-1:0] x_im,
    input logic              [         P-1:0][SYM_W-1:0] y_re,
    input logic              [         P-1:0][SYM_W-1:0] y_im,
    input logic                                          fill,
    input logic              [RPT_SLOT_W-1:0]            fill_slot,
    input logic              [           3:0]            fill_status,
          osd_monitor_if.mon                             mreg
);

  localparam int CAP_SYMS = 1024;
  localparam int ROWS = CAP_SYMS / P;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(P);
  localparam int WORD_W = 2 * SYM_W;
  localparam int RAM_W = 2 * P * WORD_W;
  localparam int INDEX_W = 11;
  localparam int COUNT_W = 11;

  typedef enum logic [2:0] {
    CAP_IDLE      = 3'd0,
    CAP_ARMED     = 3'd1,
    CAP_CAPTURING = 3'd2,
    CAP_PENDING   = 3'd3,
    CAP_FILLED    = 3'd4
  } cap_state_e;

  localparam logic [1:0] MODE_NEXT = 2'd0;
  localparam logic [1:0] MODE_ONU = 2'd1;
  localparam logic [1:0] MODE_TAG = 2'd2;
  localparam logic [1:0] MODE_STATUS = 2'd3;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  cap_state_e                  state;
  logic       [           1:0] mode;
  logic       [           7:0] match;
  logic       [           3:0] code;
  logic       [       ROW_W:0] rows;
  logic       [RPT_SLOT_W-1:0] slot;
  logic       [     TAG_W-1:0] tag;
  logic       [     ONU_W-1:0] onu;
  logic       [           3:0] status;
  logic                        selected;
  logic                        start;
  logic                        write;
  logic                        last_row;

  always_comb begin
    unique case (mode)
      MODE_NEXT, MODE_STATUS: selected = 1'b1;
      MODE_ONU: selected = beat_onu == match;
      MODE_TAG: selected = beat_tag == match;
      default: selected = 1'b0;
    endcase
  end

  assign start    = state == CAP_ARMED && beat_valid && beat_first && selected;
  assign write    = start || (state == CAP_CAPTURING && beat_valid);
  assign last_row = beat_end || rows == (ROW_W + 1)'(ROWS - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      state  <= CAP_IDLE;
      mode   <= '0;
      match  <= '0;
      code   <= '0;
      rows   <= '0;
      slot   <= '0;
      tag    <= '0;
      onu    <= '0;
      status <= '0;
    end else if (mreg.cap_cancel) begin
      state <= CAP_IDLE;
      rows  <= '0;
    end else if (mreg.cap_arm) begin
      state <= CAP_ARMED;
      mode  <= mreg.cap_mode;
      match <= mreg.cap_match;
      code  <= mreg.cap_code;
      rows  <= '0;
    end else begin
      if (write) begin
        rows <= rows + 1'b1;
        if (last_row) begin
          state <= CAP_PENDING;
        end else begin
          state <= CAP_CAPTURING;
        end
      end
      if (start) begin
        rows <= (ROW_W + 1)'(1);
        slot <= beat_slot;
        tag  <= beat_tag;
        onu  <= beat_onu;
      end
      if (state == CAP_PENDING && fill && fill_slot == slot) begin
        if (mode == MODE_STATUS && fill_status != code) begin
          state <= CAP_ARMED;
          rows  <= '0;
        end else begin
          state  <= CAP_FILLED;
          status <= fill_status;
        end
      end
    end
  end

  assign mreg.cap_state  = state;
  assign mreg.cap_count  = COUNT_W'(rows) << LANE_W;
  assign mreg.cap_tag    = state == CAP_FILLED ? tag : '0;
  assign mreg.cap_onu    = state == CAP_FILLED ? onu : '0;
  assign mreg.cap_status = state == CAP_FILLED ? status : '0;

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  // One row is one beat of both polarizations. The write is registered once
  // to keep the wide data off the selection path.
  logic              write_q;
  logic [ ROW_W-1:0] row_q;
  logic [ RAM_W-1:0] row_data;
  logic [ RAM_W-1:0] row_data_q;
  logic [ RAM_W-1:0] read_row;
  logic [ ROW_W-1:0] read_addr;
  logic [  LANE_W:0] read_word;
  logic [  LANE_W:0] read_word_q;
  logic [WORD_W-1:0] word;

  always_comb begin
    for (int s = 0; s < P; s++) begin
      row_data[WORD_W*s+:WORD_W]     = {x_im[s], x_re[s]};
      row_data[WORD_W*(P+s)+:WORD_W] = {y_im[s], y_re[s]};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write && !mreg.cap_arm && !mreg.cap_cancel;
    end
  end

  always_ff @(posedge clk) begin
    row_q      <= ROW_W'(rows);
    row_data_q <= row_data;
  end

  // Word i is position floor(i / 2) of polarization i mod 2, and position
  // r P + s is lane s of row r.
  assign read_addr = ROW_W'(mreg.cap_index[INDEX_W-1:LANE_W+1]);

  always_ff @(posedge clk) begin
    if (mreg.cap_read) begin
      read_word_q <= {mreg.cap_index[0], mreg.cap_index[LANE_W:1]};
    end
  end

  osd_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .we   (write_q),
      .waddr(row_q),
      .wdata(row_data_q),
      .re   (mreg.cap_read),
      .raddr(read_addr),
      .rdata(read_row)
  );

  assign read_word = read_word_q;
  assign word      = read_row[WORD_W*read_word+:WORD_W];

  always_ff @(posedge clk) begin
    mreg.cap_rdata <= {
      {(16 - SYM_W) {word[WORD_W-1]}},
      word[WORD_W-1:SYM_W],
      {(16 - SYM_W) {word[SYM_W-1]}},
      word[SYM_W-1:0]
    };
  end

endmodule
