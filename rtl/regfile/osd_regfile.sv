// =============================================================================
// osd_regfile.sv : APB4 register file and report queue
// =============================================================================

module osd_regfile
  import osd_pkg::*;
#(
    parameter int P = 64
) (
    input logic                   clk,
    input logic                   rst,
          osd_apb_if.completer    apb,
          osd_cfg_if.reg_side     cfg,
          osd_stat_if.reg_side    stat,
          osd_ctx_if.reg_side     ctx,
          osd_rpt_if.queue        rpt,
          osd_axis_if.tx          rpt_out,
          osd_monitor_if.reg_side mreg
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_FE_CFG = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_DESKEW_X = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_DESKEW_Y = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_AGC_TARGET = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_DET_ON = 12'h01C;
  localparam logic [APB_AW-1:0] ADDR_DET_OFF = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_DET_CFG = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_TIM_CFG = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_STK_CFG = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_FRQ_CFG = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_TAP_CFG = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_TAP_LIMITS = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_CAR_CFG = 12'h03C;
  localparam logic [APB_AW-1:0] ADDR_LLR_CFG = 12'h040;
  localparam logic [APB_AW-1:0] ADDR_PRECOMP = 12'h044;
  localparam logic [APB_AW-1:0] ADDR_QAM_CFG = 12'h068;
  localparam logic [APB_AW-1:0] ADDR_DISP_CFG = 12'h06C;
  localparam logic [APB_AW-1:0] ADDR_CNT_GRANT = 12'h080;
  localparam logic [APB_AW-1:0] ADDR_CNT_STATUS = 12'h084;
  localparam logic [APB_AW-1:0] ADDR_CNT_DETECT = 12'h0A4;
  localparam logic [APB_AW-1:0] ADDR_CNT_UNMAT = 12'h0A8;
  localparam logic [APB_AW-1:0] ADDR_MON_BURST = 12'h0B0;
  localparam logic [APB_AW-1:0] ADDR_MON_DGD = 12'h0B4;
  localparam logic [APB_AW-1:0] ADDR_MON_PDL = 12'h0B8;
  localparam logic [APB_AW-1:0] ADDR_MON_FREQ_ACQ = 12'h0BC;
  localparam logic [APB_AW-1:0] ADDR_MON_FREQ_END = 12'h0C0;
  localparam logic [APB_AW-1:0] ADDR_MON_EVM = 12'h0C4;
  localparam logic [APB_AW-1:0] ADDR_MON_SNR = 12'h0C8;
  localparam logic [APB_AW-1:0] ADDR_MON_CNT = 12'h0CC;
  localparam logic [APB_AW-1:0] ADDR_MON_CLEAR = 12'h0E0;
  localparam logic [APB_AW-1:0] ADDR_CAP_CTRL = 12'h0E4;
  localparam logic [APB_AW-1:0] ADDR_CAP_STATUS = 12'h0E8;
  localparam logic [APB_AW-1:0] ADDR_CAP_BURST = 12'h0EC;
  localparam logic [APB_AW-1:0] ADDR_CAP_INDEX = 12'h0F0;
  localparam logic [APB_AW-1:0] ADDR_CAP_DATA = 12'h0F4;
  localparam logic [APB_AW-1:0] ADDR_CTX_BASE = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h05D0_0001;
  localparam logic [31:0] RST_CTRL = 32'h0000_03DF;
  localparam logic [31:0] RST_FE_CFG = 32'h0000_00CC;
  localparam logic [31:0] RST_AGC_TARGET = 32'h0000_0200;
  localparam logic [31:0] RST_DET_ON = 32'h0000_2000;
  localparam logic [31:0] RST_DET_OFF = 32'h0000_1000;
  localparam logic [31:0] RST_DET_CFG = 32'h0002_1002;
  localparam logic [31:0] RST_TIM_CFG = 32'h0008_0400;
  localparam logic [31:0] RST_FRQ_CFG = 32'h0000_0005;
  localparam logic [31:0] RST_TAP_CFG = 32'h0000_8697;
  localparam logic [31:0] RST_TAP_LIMITS = 32'hC000_1000;
  localparam logic [31:0] RST_CAR_CFG = 32'h0408_4000;
  localparam logic [31:0] RST_PRECOMP_MID = 32'h0000_2000;
  localparam logic [31:0] RST_QAM_CFG = 32'h000F_0899;

  // The Stokes window holds 30 P vectors, and the confidence ratios of the
  // smaller window spread wider, so the layout build resets to its own limits.
  localparam logic [31:0] RST_STK_CFG_P64 = 32'h6000_C800;
  localparam logic [31:0] RST_STK_CFG_P8 = 32'h6800_999A;
  localparam logic [31:0] RST_STK_CFG = (P < 64) ? RST_STK_CFG_P8 : RST_STK_CFG_P64;

  localparam int NRW = 17 + NTAPS;  // read-write registers
  localparam int NSTATUS = 8;
  localparam int CTX_ADDR = 11;  // 0x800 to 0xFFF
  localparam int NMON_CNT = 5;
  localparam int CNT_LOCK = 0;
  localparam int CNT_UNLOCK = 1;
  localparam int CNT_SLIP = 2;
  localparam int CNT_RESEED = 3;
  localparam int CNT_ERROR = 4;
  localparam int CLEAR_RUNNING = 8;
  localparam int CAP_INDEX_W = 11;
  localparam logic [2:0] CAP_FILLED = 3'd4;

  // read-write register indices
  localparam int R_CTRL = 0;
  localparam int R_FE_CFG = 1;
  localparam int R_DESKEW_X = 2;
  localparam int R_DESKEW_Y = 3;
  localparam int R_AGC_TARGET = 4;
  localparam int R_DET_ON = 5;
  localparam int R_DET_OFF = 6;
  localparam int R_DET_CFG = 7;
  localparam int R_TIM_CFG = 8;
  localparam int R_STK_CFG = 9;
  localparam int R_FRQ_CFG = 10;
  localparam int R_TAP_CFG = 11;
  localparam int R_TAP_LIMITS = 12;
  localparam int R_CAR_CFG = 13;
  localparam int R_LLR_CFG = 14;
  localparam int R_QAM_CFG = 15;
  localparam int R_DISP_CFG = 16;
  localparam int R_PRECOMP = 17;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_CTX_WAIT,
    APB_DONE,
    APB_CAP_WAIT,
    APB_CAP_DONE
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [           31:0] rw_reg        [     NRW];
  logic [           31:0] rw_reset      [     NRW];
  logic [        NRW-1:0] rw_hit;
  logic                   ctx_hit;
  logic                   ro_hit;
  logic [           31:0] ro_data;
  logic                   mapped;
  logic [           31:0] reg_rdata;
  logic [           31:0] wmask;

  logic [           31:0] cnt_grant;
  logic [           31:0] cnt_status    [ NSTATUS];
  logic [           31:0] cnt_detect;
  logic [           31:0] cnt_unmatched;
  logic [   RPT_SLOT_W:0] rpt_level;

  logic [           31:0] mon_burst;
  logic [           15:0] mon_dgd;
  logic [           15:0] mon_pdl;
  logic [     FREQ_W-1:0] mon_freq_acq;
  logic [     FREQ_W-1:0] mon_freq_end;
  logic [           15:0] mon_evm;
  logic [           15:0] mon_snr;
  logic [           15:0] run_evm;
  logic [           15:0] run_snr;
  logic [           31:0] mon_cnt       [NMON_CNT];
  logic [           31:0] cap_ctrl;
  logic [CAP_INDEX_W-1:0] cap_index;

  always_comb begin
    for (int r = 0; r < NRW; r++) begin
      rw_reset[r] = 32'd0;
    end
    rw_reset[R_CTRL]            = RST_CTRL;
    rw_reset[R_FE_CFG]          = RST_FE_CFG;
    rw_reset[R_AGC_TARGET]      = RST_AGC_TARGET;
    rw_reset[R_DET_ON]          = RST_DET_ON;
    rw_reset[R_DET_OFF]         = RST_DET_OFF;
    rw_reset[R_DET_CFG]         = RST_DET_CFG;
    rw_reset[R_TIM_CFG]         = RST_TIM_CFG;
    rw_reset[R_STK_CFG]         = RST_STK_CFG;
    rw_reset[R_FRQ_CFG]         = RST_FRQ_CFG;
    rw_reset[R_TAP_CFG]         = RST_TAP_CFG;
    rw_reset[R_TAP_LIMITS]      = RST_TAP_LIMITS;
    rw_reset[R_CAR_CFG]         = RST_CAR_CFG;
    rw_reset[R_QAM_CFG]         = RST_QAM_CFG;
    rw_reset[R_PRECOMP+NTAPS/2] = RST_PRECOMP_MID;
  end

  always_comb begin
    rw_hit               = '0;
    rw_hit[R_CTRL]       = apb.paddr == ADDR_CTRL;
    rw_hit[R_FE_CFG]     = apb.paddr == ADDR_FE_CFG;
    rw_hit[R_DESKEW_X]   = apb.paddr == ADDR_DESKEW_X;
    rw_hit[R_DESKEW_Y]   = apb.paddr == ADDR_DESKEW_Y;
    rw_hit[R_AGC_TARGET] = apb.paddr == ADDR_AGC_TARGET;
    rw_hit[R_DET_ON]     = apb.paddr == ADDR_DET_ON;
    rw_hit[R_DET_OFF]    = apb.paddr == ADDR_DET_OFF;
    rw_hit[R_DET_CFG]    = apb.paddr == ADDR_DET_CFG;
    rw_hit[R_TIM_CFG]    = apb.paddr == ADDR_TIM_CFG;
    rw_hit[R_STK_CFG]    = apb.paddr == ADDR_STK_CFG;
    rw_hit[R_FRQ_CFG]    = apb.paddr == ADDR_FRQ_CFG;
    rw_hit[R_TAP_CFG]    = apb.paddr == ADDR_TAP_CFG;
    rw_hit[R_TAP_LIMITS] = apb.paddr == ADDR_TAP_LIMITS;
    rw_hit[R_CAR_CFG]    = apb.paddr == ADDR_CAR_CFG;
    rw_hit[R_LLR_CFG]    = apb.paddr == ADDR_LLR_CFG;
    rw_hit[R_QAM_CFG]    = apb.paddr == ADDR_QAM_CFG;
    rw_hit[R_DISP_CFG]   = apb.paddr == ADDR_DISP_CFG;
    for (int k = 0; k < NTAPS; k++) begin
      rw_hit[R_PRECOMP+k] = apb.paddr == ADDR_PRECOMP + APB_AW'(4 * k);
    end
  end

  assign ctx_hit = (apb.paddr >= ADDR_CTX_BASE) && (apb.paddr[1:0] == 2'b00);

  always_comb begin
    ro_hit  = 1'b1;
    ro_data = 32'd0;
    unique case (apb.paddr)
      ADDR_ID:           ro_data = ID_VALUE;
      ADDR_STATUS: begin
        ro_data[4:0]   = stat.grant_level;
        ro_data[9:8]   = stat.ctx_busy;
        ro_data[10]    = stat.burst_live;
        ro_data[20:16] = rpt_level;
      end
      ADDR_CNT_GRANT:    ro_data = cnt_grant;
      ADDR_CNT_DETECT:   ro_data = cnt_detect;
      ADDR_CNT_UNMAT:    ro_data = cnt_unmatched;
      ADDR_MON_BURST:    ro_data = mon_burst;
      ADDR_MON_DGD:      ro_data = 32'(mon_dgd);
      ADDR_MON_PDL:      ro_data = 32'($signed(mon_pdl));
      ADDR_MON_FREQ_ACQ: ro_data = 32'($signed(mon_freq_acq));
      ADDR_MON_FREQ_END: ro_data = 32'($signed(mon_freq_end));
      ADDR_MON_EVM:      ro_data = {run_evm, mon_evm};
      ADDR_MON_SNR:      ro_data = {run_snr, mon_snr};
      ADDR_MON_CLEAR:    ro_data = 32'd0;
      ADDR_CAP_CTRL:     ro_data = {2'b00, cap_ctrl[29:0]};
      ADDR_CAP_STATUS: begin
        ro_data[2:0]   = mreg.cap_state;
        ro_data[26:16] = mreg.cap_count;
      end
      ADDR_CAP_BURST: begin
        ro_data[7:0]   = mreg.cap_tag;
        ro_data[15:8]  = mreg.cap_onu;
        ro_data[19:16] = mreg.cap_status;
      end
      ADDR_CAP_INDEX:    ro_data = 32'(cap_index);
      ADDR_CAP_DATA:     ro_data = 32'd0;
      default: begin
        ro_hit = 1'b0;
        for (int c = 0; c < NSTATUS; c++) begin
          if (apb.paddr == ADDR_CNT_STATUS + APB_AW'(4 * c)) begin
            ro_hit  = 1'b1;
            ro_data = cnt_status[c];
          end
        end
        for (int c = 0; c < NMON_CNT; c++) begin
          if (apb.paddr == ADDR_MON_CNT + APB_AW'(4 * c)) begin
            ro_hit  = 1'b1;
            ro_data = mon_cnt[c];
          end
        end
      end
    endcase
  end

  always_comb begin
    reg_rdata = ro_data;
    for (int r = 0; r < NRW; r++) begin
      if (rw_hit[r]) begin
        reg_rdata = rw_reg[r];
      end
    end
  end

  assign mapped = (|rw_hit) || ro_hit || ctx_hit;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{apb.pstrb[b]}};
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  apb_state_e        apb_state;
  logic              access;
  logic       [31:0] ctx_rdata_q;
  logic              cap_data_hit;
  logic              cap_readable;
  logic              cap_wait;
  logic              cap_done;

  assign access       = apb.psel && apb.penable && !rst;
  assign cap_data_hit = apb.paddr == ADDR_CAP_DATA && !apb.pwrite;
  assign cap_readable = mreg.cap_state == CAP_FILLED && 12'(cap_index) < {mreg.cap_count, 1'b0};
  assign cap_wait     = access && cap_data_hit && cap_readable && apb_state == APB_IDLE;

  always_ff @(posedge clk) begin
    if (rst) begin
      apb_state <= APB_IDLE;
    end else begin
      unique case (apb_state)
        APB_IDLE: begin
          if (access && ctx_hit) begin
            apb_state <= APB_CTX_WAIT;
          end else if (cap_wait) begin
            apb_state <= APB_CAP_WAIT;
          end
        end
        APB_CAP_WAIT: apb_state <= APB_CAP_DONE;
        APB_CAP_DONE: apb_state <= APB_IDLE;
        APB_CTX_WAIT: begin
          if (ctx.ack) begin
            apb_state <= APB_DONE;
          end
        end
        APB_DONE: begin
          apb_state <= APB_IDLE;
        end
        default: apb_state <= APB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctx.ack) begin
      ctx_rdata_q <= ctx.rdata;
    end
  end

  assign ctx.req   = apb_state == APB_CTX_WAIT;
  assign ctx.we    = apb.pwrite;
  assign ctx.index = apb.paddr[CTX_ADDR-1:3];
  assign ctx.word  = apb.paddr[2];
  assign ctx.wdata = apb.pwdata;
  assign ctx.strb  = apb.pstrb;

  // A context access completes in APB_DONE, one cycle after the ack, so that
  // the read data comes from a register and the request has dropped.
  always_comb begin
    apb.pready  = 1'b0;
    apb.pslverr = 1'b0;
    apb.prdata  = 32'd0;
    if (access) begin
      if (ctx_hit) begin
        apb.pready = apb_state == APB_DONE;
        apb.prdata = (apb_state == APB_DONE && !apb.pwrite) ? ctx_rdata_q : 32'd0;
      end else if (cap_wait || apb_state == APB_CAP_WAIT) begin
        apb.pready = 1'b0;
      end else if (apb_state == APB_CAP_DONE) begin
        apb.pready = 1'b1;
        apb.prdata = mreg.cap_rdata;
      end else begin
        apb.pready  = 1'b1;
        apb.pslverr = !mapped;
        apb.prdata  = (mapped && !apb.pwrite) ? reg_rdata : 32'd0;
      end
    end
  end

  // A capture read is sent in the first access cycle, and the word returns
  // two cycles later.
  assign mreg.cap_read  = cap_wait;
  assign mreg.cap_index = cap_index;
  assign cap_done       = access && cap_data_hit && apb.pready;

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int r = 0; r < NRW; r++) begin
        rw_reg[r] <= rw_reset[r];
      end
    end else if (access && apb.pwrite && !ctx_hit) begin
      for (int r = 0; r < NRW; r++) begin
        if (rw_hit[r]) begin
          rw_reg[r] <= (rw_reg[r] & ~wmask) | (apb.pwdata & wmask);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control fields
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg.cfg                       = '0;
    cfg.cfg.rx_enable             = rw_reg[R_CTRL][0];
    cfg.cfg.dc_enable             = rw_reg[R_CTRL][1];
    cfg.cfg.iq_enable             = rw_reg[R_CTRL][2];
    cfg.cfg.clk_track_enable      = rw_reg[R_CTRL][3];
    cfg.cfg.freq_track_enable     = rw_reg[R_CTRL][4];
    cfg.cfg.freq_prior_enable     = rw_reg[R_CTRL][5];
    cfg.cfg.dd_enable             = rw_reg[R_CTRL][6];
    cfg.cfg.reseed_enable         = rw_reg[R_CTRL][7];
    cfg.cfg.payload_stokes_enable = rw_reg[R_CTRL][8];
    cfg.cfg.trial_enable          = rw_reg[R_CTRL][9];
    cfg.cfg.offset_seed_enable    = rw_reg[R_CTRL][10];
    cfg.cfg.dc_shift              = rw_reg[R_FE_CFG][3:0];
    cfg.cfg.iq_shift              = rw_reg[R_FE_CFG][7:4];
    cfg.cfg.deskew[0]             = rw_reg[R_DESKEW_X][15:0];
    cfg.cfg.deskew[1]             = rw_reg[R_DESKEW_X][31:16];
    cfg.cfg.deskew[2]             = rw_reg[R_DESKEW_Y][15:0];
    cfg.cfg.deskew[3]             = rw_reg[R_DESKEW_Y][31:16];
    cfg.cfg.agc_target            = rw_reg[R_AGC_TARGET][GAIN_W-1:0];
    cfg.cfg.det_on                = rw_reg[R_DET_ON][PWR_W-1:0];
    cfg.cfg.det_off               = rw_reg[R_DET_OFF][PWR_W-1:0];
    cfg.cfg.det_count             = rw_reg[R_DET_CFG][3:0];
    cfg.cfg.loss_count            = rw_reg[R_DET_CFG][15:8];
    cfg.cfg.step_shift            = rw_reg[R_DET_CFG][19:16];
    cfg.cfg.clk_line_min          = rw_reg[R_TIM_CFG][15:0];
    cfg.cfg.clk_track_shift       = rw_reg[R_TIM_CFG][19:16];
    cfg.cfg.conf_min              = rw_reg[R_STK_CFG][15:0];
    cfg.cfg.conf_power_min        = rw_reg[R_STK_CFG][31:16];
    cfg.cfg.freq_track_shift      = rw_reg[R_FRQ_CFG][3:0];
    cfg.cfg.cma_shift             = rw_reg[R_TAP_CFG][3:0];
    cfg.cfg.dd_shift              = rw_reg[R_TAP_CFG][7:4];
    cfg.cfg.cma_fast_shift        = rw_reg[R_TAP_CFG][11:8];
    cfg.cfg.cma_fast_cycles       = rw_reg[R_TAP_CFG][15:12];
    cfg.cfg.singular_min          = rw_reg[R_TAP_LIMITS][15:0];
    cfg.cfg.diverge_max           = rw_reg[R_TAP_LIMITS][31:16];
    cfg.cfg.sync_min              = rw_reg[R_CAR_CFG][15:0];
    cfg.cfg.vv_half               = rw_reg[R_CAR_CFG][19:16];
    cfg.cfg.freq_fb_shift         = rw_reg[R_CAR_CFG][23:20];
    cfg.cfg.slip_pilots           = rw_reg[R_CAR_CFG][26:24];
    cfg.cfg.llr_scale_man         = rw_reg[R_LLR_CFG][15:0];
    cfg.cfg.rde_shift             = rw_reg[R_QAM_CFG][3:0];
    cfg.cfg.dd16_shift            = rw_reg[R_QAM_CFG][7:4];
    cfg.cfg.rde_cycles            = rw_reg[R_QAM_CFG][15:8];
    cfg.cfg.bps_half              = rw_reg[R_QAM_CFG][19:16];
    cfg.cfg.gd_coef               = rw_reg[R_DISP_CFG][15:0];
    for (int k = 0; k < NTAPS; k++) begin
      cfg.cfg.precomp[k][0] = rw_reg[R_PRECOMP+k][15:0];
      cfg.cfg.precomp[k][1] = rw_reg[R_PRECOMP+k][31:16];
    end
  end

  // ---------------------------------------------------------------------------
  // Report queue
  // ---------------------------------------------------------------------------
  logic [     RPT_W-1:0] slot_data   [RPT_SLOTS];
  logic [ RPT_SLOTS-1:0] slot_filled;
  logic [RPT_SLOT_W-1:0] head;
  logic [RPT_SLOT_W-1:0] tail;
  logic                  reserve;
  logic                  pop;
  logic                  sending;
  logic [           1:0] beat;
  logic [     RPT_W-1:0] out_report;
  logic [           3:0] out_status;

  assign rpt.rsv_ready = !rst && (rpt_level != (RPT_SLOT_W + 1)'(RPT_SLOTS));
  assign rpt.rsv_slot  = tail;
  assign rpt.seq_ready = !rst;
  assign rpt.mon_ready = !rst;
  assign reserve       = rpt.rsv_valid && rpt.rsv_ready;

  always_ff @(posedge clk) begin
    if (rpt.seq_valid && rpt.seq_ready) begin
      slot_data[rpt.seq_slot] <= rpt.seq_report;
    end
    if (rpt.mon_valid && rpt.mon_ready) begin
      slot_data[rpt.mon_slot] <= rpt.mon_report;
    end
  end

  // output beats
  assign pop = sending && rpt_out.tready && (beat == 2'(RPT_BEATS - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_filled <= '0;
      head        <= '0;
      tail        <= '0;
      rpt_level   <= '0;
      sending     <= 1'b0;
      beat        <= '0;
    end else begin
      if (reserve) begin
        tail <= tail + 1'b1;
      end
      rpt_level <= rpt_level + (RPT_SLOT_W + 1)'(reserve) - (RPT_SLOT_W + 1)'(pop);

      if (rpt.seq_valid) begin
        slot_filled[rpt.seq_slot] <= 1'b1;
      end
      if (rpt.mon_valid) begin
        slot_filled[rpt.mon_slot] <= 1'b1;
      end

      if (!sending) begin
        if (rpt_level != '0 && slot_filled[head]) begin
          sending <= 1'b1;
          beat    <= '0;
        end
      end else if (rpt_out.tready) begin
        beat <= beat + 1'b1;
        if (pop) begin
          sending           <= 1'b0;
          slot_filled[head] <= 1'b0;
          head              <= head + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!sending && slot_filled[head]) begin
      out_report <= slot_data[head];
    end
  end

  assign out_status     = out_report[19:16];
  assign rpt_out.tvalid = sending && !rst;
  assign rpt_out.tdata  = out_report[64*beat+:64];
  assign rpt_out.tuser  = 1'b0;
  assign rpt_out.tlast  = beat == 2'(RPT_BEATS - 1);

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  logic cap_ctrl_write;
  logic cap_index_write;

  assign cap_ctrl_write  = access && apb.pwrite && apb.paddr == ADDR_CAP_CTRL;
  assign cap_index_write = access && apb.pwrite && apb.paddr == ADDR_CAP_INDEX;

  always_ff @(posedge clk) begin
    if (rst) begin
      cap_ctrl        <= '0;
      cap_index       <= '0;
      mreg.cap_arm    <= 1'b0;
      mreg.cap_cancel <= 1'b0;
    end else begin
      mreg.cap_arm    <= cap_ctrl_write && apb.pstrb[3] && apb.pwdata[31];
      mreg.cap_cancel <= cap_ctrl_write && apb.pstrb[3] && apb.pwdata[30];
      if (cap_ctrl_write) begin
        cap_ctrl <= (cap_ctrl & ~wmask) | (apb.pwdata & wmask & 32'h000F_FF03);
      end
      if (cap_index_write) begin
        cap_index <= CAP_INDEX_W'((32'(cap_index) & ~wmask) | (apb.pwdata & wmask));
      end else if (cap_done) begin
        cap_index <= cap_index + 1'b1;
      end
    end
  end

  assign mreg.cap_mode  = cap_ctrl[1:0];
  assign mreg.cap_match = cap_ctrl[15:8];
  assign mreg.cap_code  = cap_ctrl[19:16];

  // ---------------------------------------------------------------------------
  // Monitor registers
  // ---------------------------------------------------------------------------
  // A clear and a measured burst in the same cycle leave the burst's own
  // increment, so no burst is lost to a clear.
  logic        measured;
  logic [31:0] clear_bits;
  logic [31:0] mon_inc    [NMON_CNT];
  logic        run_valid;
  logic        run_update;
  logic        run_clear;
  logic [16:0] evm_step;
  logic [16:0] snr_step;

  assign measured = rpt.mon_valid && rpt.mon_ready;
  assign clear_bits      = (access && apb.pwrite && apb.paddr == ADDR_MON_CLEAR)
                         ? apb.pwdata & wmask : 32'd0;
  assign run_clear = clear_bits[CLEAR_RUNNING];
  assign run_update = measured && rpt.mon_report.evm != 16'hFFFF;
  assign evm_step = 17'({1'b0, rpt.mon_report.evm} - {1'b0, run_evm});
  assign snr_step = 17'($signed(
      {rpt.mon_report.snr[15], rpt.mon_report.snr}
  ) - $signed(
      {run_snr[15], run_snr}
  ));

  always_comb begin
    for (int c = 0; c < NMON_CNT; c++) begin
      mon_inc[c] = 32'd0;
    end
    if (measured) begin
      mon_inc[CNT_LOCK]   = 32'(rpt.mon_report.flags[FLAG_LOCKED]);
      mon_inc[CNT_UNLOCK] = 32'(!rpt.mon_report.flags[FLAG_LOCKED]);
      mon_inc[CNT_SLIP]   = 32'(rpt.mon_report.slips);
      mon_inc[CNT_RESEED] = 32'(rpt.mon_report.reseeds);
      mon_inc[CNT_ERROR]  = 32'(rpt.mon_report.status != ST_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NMON_CNT; c++) begin
        mon_cnt[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NMON_CNT; c++) begin
        mon_cnt[c] <= (clear_bits[c] ? 32'd0 : mon_cnt[c]) + mon_inc[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mon_burst    <= '0;
      mon_dgd      <= '0;
      mon_pdl      <= '0;
      mon_freq_acq <= '0;
      mon_freq_end <= '0;
      mon_evm      <= '0;
      mon_snr      <= '0;
    end else if (measured) begin
      mon_burst        <= '0;
      mon_burst[7:0]   <= rpt.mon_report.tag;
      mon_burst[15:8]  <= rpt.mon_report.onu;
      mon_burst[19:16] <= rpt.mon_report.status;
      mon_burst[20]    <= rpt.mon_report.fmt;
      mon_burst[24]    <= rpt.mon_report.flags[FLAG_LOCKED];
      mon_burst[31]    <= 1'b1;
      mon_dgd          <= rpt.mon_report.dgd;
      mon_pdl          <= rpt.mon_report.pdl;
      mon_freq_acq     <= mreg.freq_acq;
      mon_freq_end     <= rpt.mon_report.freq;
      mon_evm          <= rpt.mon_report.evm;
      mon_snr          <= rpt.mon_report.snr;
    end
  end

  // running EVM and SNR, weight 1/8
  always_ff @(posedge clk) begin
    if (rst) begin
      run_valid <= 1'b0;
      run_evm   <= '0;
      run_snr   <= '0;
    end else if (run_update) begin
      run_valid <= 1'b1;
      if (!run_valid || run_clear) begin
        run_evm <= rpt.mon_report.evm;
        run_snr <= rpt.mon_report.snr;
      end else begin
        run_evm <= 16'($signed({1'b0, run_evm}) + ($signed(evm_step) >>> 3));
        run_snr <= 16'($signed({run_snr[15], run_snr}) + ($signed(snr_step) >>> 3));
      end
    end else if (run_clear) begin
      run_valid <= 1'b0;
      run_evm   <= '0;
      run_snr   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_grant     <= '0;
      cnt_detect    <= '0;
      cnt_unmatched <= '0;
      for (int c = 0; c < NSTATUS; c++) begin
        cnt_status[c] <= '0;
      end
    end else begin
      if (reserve) begin
        cnt_grant <= cnt_grant + 1'b1;
      end
      if (stat.detect) begin
        cnt_detect <= cnt_detect + 1'b1;
      end
      if (stat.unmatched) begin
        cnt_unmatched <= cnt_unmatched + 1'b1;
      end
      if (pop && (out_status < 4'(NSTATUS))) begin
        cnt_status[out_status[2:0]] <= cnt_status[out_status[2:0]] + 1'b1;
      end
    end
  end

endmodule
