// =============================================================================
// osd_burst_seq_table.sv : ONU context table and its access order
// =============================================================================

module osd_burst_seq_table
  import osd_pkg::*;
#(
    parameter int ENTRIES = NONU
) (
    input logic clk,
    input logic rst,

    // write-back from the monitor
    input logic                 wb_valid,
    input logic     [ONU_W-1:0] wb_onu,
    input osd_ctx_t             wb_entry,

    // arming read
    input  logic                 arm_req,
    input  logic     [ONU_W-1:0] arm_onu,
    output logic                 arm_grant,
    output logic                 arm_rsp_valid,
    output osd_ctx_t             arm_rsp,

    // register access
    input  logic             reg_req,
    input  logic             reg_we,
    input  logic [ONU_W-1:0] reg_index,
    input  logic             reg_word,
    input  logic [     31:0] reg_wdata,
    output logic             reg_ack,
    output logic [     31:0] reg_rdata,

    // every table write, for forwarding
    output logic                 fwd_valid,
    output logic     [ONU_W-1:0] fwd_onu,
    output osd_ctx_t             fwd_entry,

    output logic wb_overflow
);

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_READ,
    TBL_MODIFY
  } osd_tbl_state_e;

  osd_tbl_state_e               reg_state;
  logic           [ENTRIES-1:0] written;
  logic                         ram_en;
  logic                         ram_we;
  logic           [  ONU_W-1:0] ram_addr;
  osd_ctx_t                     ram_wdata;
  osd_ctx_t                     ram_rdata;
  osd_ctx_t                     old_entry;
  osd_ctx_t                     merged;
  logic                         read_written;

  // ---------------------------------------------------------------------------
  // Requests in priority order
  // ---------------------------------------------------------------------------
  logic                         reg_write;
  logic                         wb_buf_valid;
  logic           [  ONU_W-1:0] wb_buf_onu;
  osd_ctx_t                     wb_buf_entry;
  logic                         take_buf;
  logic                         take_wb;
  logic                         take_arm;
  logic                         take_reg;

  assign reg_write = reg_state == TBL_MODIFY;
  assign take_buf = !reg_write && wb_buf_valid;
  assign take_wb = !reg_write && !wb_buf_valid && wb_valid;
  assign take_arm = !reg_write && !wb_buf_valid && !wb_valid && arm_req;
  assign take_reg  = !reg_write && !wb_buf_valid && !wb_valid && !arm_req
                  && reg_state == TBL_IDLE && reg_req;
  assign arm_grant = take_arm;

  // A write-back that meets the write half of a register access waits one
  // cycle, because nothing may come between the two halves.
  always_ff @(posedge clk) begin
    if (rst) begin
      wb_buf_valid <= 1'b0;
    end else if (wb_valid && !take_wb) begin
      wb_buf_valid <= 1'b1;
    end else if (take_buf) begin
      wb_buf_valid <= 1'b0;
    end
  end

  // A write-back held behind the write half of an APB write to its own entry
  // takes the APB word, because the APB write counts as the later one.
  osd_ctx_t wb_held;

  always_comb begin
    wb_held       = wb_entry;
    wb_held.valid = 1'b1;
    if (reg_write && reg_index == wb_onu) begin
      if (reg_word) begin
        wb_held.freq  = reg_wdata[FREQ_W-1:0];
        wb_held.valid = reg_wdata[31];
      end else begin
        wb_held.gain      = reg_wdata[GAIN_W-1:0];
        wb_held.clk_phase = reg_wdata[31:16];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid && !take_wb) begin
      wb_buf_onu   <= wb_onu;
      wb_buf_entry <= wb_held;
    end
  end

  assign wb_overflow = wb_valid && wb_buf_valid && !take_buf;

  // ---------------------------------------------------------------------------
  // Port of the table RAM
  // ---------------------------------------------------------------------------
  assign old_entry   = read_written ? ram_rdata : '0;

  always_comb begin
    merged = old_entry;
    if (reg_word) begin
      merged.freq  = reg_wdata[FREQ_W-1:0];
      merged.valid = reg_wdata[31];
    end else begin
      merged.gain      = reg_wdata[GAIN_W-1:0];
      merged.clk_phase = reg_wdata[31:16];
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = reg_index;
    ram_wdata = merged;
    if (reg_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (take_buf) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = wb_buf_onu;
      ram_wdata = wb_buf_entry;
    end else if (take_wb) begin
      ram_en          = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = wb_onu;
      ram_wdata       = wb_entry;
      ram_wdata.valid = 1'b1;
    end else if (take_arm) begin
      ram_en   = written[arm_onu];
      ram_addr = arm_onu;
    end else if (take_reg) begin
      ram_en = written[reg_index];
    end
  end

  osd_ram_1p #(
      .WIDTH(CTX_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en && !rst),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else if (ram_en && ram_we) begin
      written[ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_arm) begin
      read_written <= written[arm_onu];
    end else if (take_reg) begin
      read_written <= written[reg_index];
    end
  end

  assign fwd_valid = ram_en && ram_we;
  assign fwd_onu   = ram_addr;
  assign fwd_entry = ram_wdata;

  // ---------------------------------------------------------------------------
  // Arming response and register access
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      arm_rsp_valid <= 1'b0;
      reg_state     <= TBL_IDLE;
    end else begin
      arm_rsp_valid <= take_arm;
      unique case (reg_state)
        TBL_IDLE: begin
          if (take_reg) begin
            reg_state <= reg_we ? TBL_MODIFY : TBL_READ;
          end
        end
        default: reg_state <= TBL_IDLE;
      endcase
    end
  end

  assign arm_rsp = old_entry;
  assign reg_ack = reg_state != TBL_IDLE;
  assign reg_rdata = reg_word ? {old_entry.valid, 11'd0, old_entry.freq}
                              : {old_entry.clk_phase, old_entry.gain};

endmodule
