// =============================================================================
// osd_stokes_pdl.sv : PDL from the offset of the Stokes cloud
// =============================================================================

module osd_stokes_pdl (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     start,
    input  logic                     abort,
    input  logic        [ 3:0][15:0] mean,
    output logic                     done,
    output logic signed [15:0]       pdl
);

  // ---------------------------------------------------------------------------
  // Constants and control
  // ---------------------------------------------------------------------------
  localparam int CW = 22;
  localparam int ITER = 12;
  localparam int ITER_W = 4;
  localparam int MUL_W = 16;

  // prod sqrt(1 + 4^-i), i = 0 .. 11, Q2.14, and its square, Q2.13
  localparam logic signed [MUL_W-1:0] GAIN_Q14 = MUL_W'(26981);
  localparam logic signed [MUL_W-1:0] GAIN_SQ_Q13 = MUL_W'(22215);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_NORM,
    ST_LOAD,
    ST_VEC_12,
    ST_VEC_3,
    ST_DIVIDE,
    ST_TABLE,
    ST_OUT
  } state_e;

  state_e state;
  logic [ITER_W-1:0] iter;
  logic div_done;
  logic [1:0] table_step;

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      state      <= ST_IDLE;
      iter       <= '0;
      table_step <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: if (start) state <= ST_NORM;
        ST_NORM: state <= ST_LOAD;
        ST_LOAD: begin
          state <= ST_VEC_12;
          iter  <= '0;
        end
        ST_VEC_12: begin
          if (iter == ITER_W'(ITER - 1)) begin
            state <= ST_VEC_3;
            iter  <= '0;
          end else begin
            iter <= iter + ITER_W'(1);
          end
        end
        ST_VEC_3: begin
          if (iter == ITER_W'(ITER - 1)) begin
            state <= ST_DIVIDE;
          end else begin
            iter <= iter + ITER_W'(1);
          end
        end
        ST_DIVIDE: begin
          if (div_done) begin
            state      <= ST_TABLE;
            table_step <= '0;
          end
        end
        ST_TABLE: begin
          table_step <= table_step + 2'd1;
          if (table_step == 2'd2) begin
            state <= ST_OUT;
          end
        end
        ST_OUT: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Block-floating normalization on mean(s0)
  // ---------------------------------------------------------------------------
  logic [15:0] mean_reg[4];
  logic [ 3:0] lead;

  always_comb begin
    lead = 4'd0;
    for (int b = 0; b < 16; b++) begin
      if (mean_reg[0][b]) begin
        lead = 4'(b);
      end
    end
  end

  // mean(s0) is brought to [2^14, 2^15), the offset components by the same
  // shift, which keeps every value inside 16 signed bits.
  logic [3:0] up_shift;
  logic signed [MUL_W-1:0] norm_0, norm_1, norm_2, norm_3;

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      for (int k = 0; k < 4; k++) begin
        mean_reg[k] <= mean[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_NORM) begin
      up_shift <= (lead >= 4'd14) ? 4'd0 : 4'd14 - lead;
    end
  end

  always_comb begin
    if (mean_reg[0][15]) begin
      norm_0 = MUL_W'(mean_reg[0] >> 1);
      norm_1 = $signed(mean_reg[1]) >>> 1;
      norm_2 = $signed(mean_reg[2]) >>> 1;
      norm_3 = $signed(mean_reg[3]) >>> 1;
    end else begin
      norm_0 = MUL_W'(mean_reg[0] << up_shift);
      norm_1 = MUL_W'($signed(mean_reg[1]) <<< up_shift);
      norm_2 = MUL_W'($signed(mean_reg[2]) <<< up_shift);
      norm_3 = MUL_W'($signed(mean_reg[3]) <<< up_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude of the offset, two vectoring passes
  // ---------------------------------------------------------------------------
  // One iteration per cycle, because the direction of an iteration is the
  // sign of the previous one's adder. The unit still delivers long before
  // the first Jacobi engine is done.
  logic signed [CW-1:0] vx, vy, third;
  logic [CW-2:0] divisor;
  logic signed [CW-1:0] x_1, y_1;
  logic divide;
  logic signed [2*MUL_W-1:0] third_product, divisor_product;

  assign third_product   = norm_3 * GAIN_Q14;
  assign divisor_product = norm_0 * GAIN_SQ_Q13;

  always_comb begin
    x_1 = vy[CW-1] ? vx - (vy >>> iter) : vx + (vy >>> iter);
    y_1 = vy[CW-1] ? vy + (vx >>> iter) : vy - (vx >>> iter);
  end

  always_ff @(posedge clk) begin
    case (state)
      ST_LOAD: begin
        vx      <= norm_1[MUL_W-1] ? -CW'(norm_1) : CW'(norm_1);
        vy      <= CW'(norm_2);
        third   <= CW'(third_product >>> 14);
        divisor <= (CW - 1)'(divisor_product >>> 13);
      end
      ST_VEC_12: begin
        if (iter == ITER_W'(ITER - 1)) begin
          vx <= x_1;
          vy <= third;
        end else begin
          vx <= x_1;
          vy <= y_1;
        end
      end
      ST_VEC_3: begin
        vx <= x_1;
        vy <= y_1;
      end
      default: ;
    endcase
  end

  // the divider reads the final magnitude from its register
  always_ff @(posedge clk) begin
    if (rst || abort) begin
      divide <= 1'b0;
    end else begin
      divide <= state == ST_VEC_3 && iter == ITER_W'(ITER - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Degree of polarization and table
  // ---------------------------------------------------------------------------
  logic [15:0] dop;
  logic [15:0] table_lo, table_hi;
  logic [15:0] base;
  logic signed [MUL_W-1:0] slope;
  logic signed [2*MUL_W-1:0] step;
  logic [7:0] fraction;
  logic [16:0] sum;

  osd_stokes_div #(
      .W(CW - 1)
  ) u_div (
      .clk  (clk),
      .rst  (rst),
      .start(divide),
      .num  ((CW - 1)'(vx)),
      .den  (divisor),
      .done (div_done),
      .ratio(dop)
  );

  osd_stokes_pdl_table u_table (
      .index   (dop[15:8]),
      .value_lo(table_lo),
      .value_hi(table_hi)
  );

  always_ff @(posedge clk) begin
    if (state == ST_TABLE) begin
      case (table_step)
        2'd0: begin
          base     <= table_lo;
          slope    <= $signed(table_hi - table_lo);
          fraction <= dop[7:0];
        end
        2'd1: step <= slope * $signed({8'd0, fraction});
        default: sum <= 17'(base) + 17'(step >>> 8);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_OUT) begin
      pdl <= (sum[16] || sum[15] || dop == 16'hFFFF) ? 16'sh7FFF : $signed(sum[15:0]);
    end
  end

endmodule
