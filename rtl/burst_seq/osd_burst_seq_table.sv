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
    input  logic [      3:0] reg_strb,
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
  logic           [       31:0] reg_mask;

  // ---------------------------------------------------------------------------
  // Register words of an entry
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] word_of(osd_ctx_t entry, logic word);
    return word ? {entry.valid, 11'd0, entry.freq} : {entry.clk_phase, entry.gain};
  endfunction

  function automatic osd_ctx_t with_word(osd_ctx_t entry, logic word, logic [31:0] value);
    osd_ctx_t out;
    out = entry;
    if (word) begin
      out.freq  = value[FREQ_W-1:0];
      out.valid = value[31];
    end else begin
      out.gain      = value[GAIN_W-1:0];
      out.clk_phase = value[31:16];
    end
    return out;
  endfunction

  // strobed bytes of the APB word replace those of the word they land on
  function automatic osd_ctx_t strobed(osd_ctx_t entry, logic word, logic [31:0] wdata,
                                       logic [31:0] mask);
    return with_word(entry, word, (word_of(entry, word) & ~mask) | (wdata & mask));
  endfunction

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      reg_mask[8*b+:8] = {8{reg_strb[b]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Requests in priority order
  // ---------------------------------------------------------------------------
  logic                 reg_write;
  logic                 wb_buf_valid;
  logic     [ONU_W-1:0] wb_buf_onu;
  osd_ctx_t             wb_buf_entry;
  logic                 take_buf;
  logic                 take_wb;
  logic                 take_arm;
  logic                 take_reg;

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
  // takes the strobed bytes of the APB word, because the APB write counts as
  // the later one.
  osd_ctx_t wb_full;
  osd_ctx_t wb_held;

  always_comb begin
    wb_full       = wb_entry;
    wb_full.valid = 1'b1;
    wb_held       = wb_full;
    if (reg_write && reg_index == wb_onu) begin
      wb_held = strobed(wb_full, reg_word, reg_wdata, reg_mask);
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
  assign old_entry = read_written ? ram_rdata : '0;

  assign merged = strobed(old_entry, reg_word, reg_wdata, reg_mask);

  // A write half without strobes leaves the RAM alone, so it neither marks
  // the entry written nor forwards anything.
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = reg_index;
    ram_wdata = merged;
    if (reg_write) begin
      ram_en = |reg_strb;
      ram_we = 1'b1;
    end else if (take_buf) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = wb_buf_onu;
      ram_wdata = wb_buf_entry;
    end else if (take_wb) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = wb_onu;
      ram_wdata = wb_full;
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

  assign arm_rsp   = old_entry;
  assign reg_ack   = reg_state != TBL_IDLE;
  assign reg_rdata = word_of(old_entry, reg_word);

endmodule
