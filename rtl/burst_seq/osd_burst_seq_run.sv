// =============================================================================
// osd_burst_seq_run.sv : run of consecutive flagged sub-blocks
// =============================================================================

module osd_burst_seq_run
  import osd_pkg::*;
#(
    parameter  int NSB   = 8,
    parameter  int CNT_W = 8,
    localparam int SUB_W = (NSB > 1) ? $clog2(NSB) : 1
) (
    input  logic              clk,
    input  logic              rst,
    input  logic [   NSB-1:0] flags,
    input  logic [ CNT_W-1:0] need,        // at least 1
    input  logic [TIME_W-1:0] cycle_time,
    output logic              hit,
    output logic              hit_carry,   // run began in an earlier cycle
    output logic [TIME_W-1:0] hit_time,
    output logic [ SUB_W-1:0] hit_sub,
    output logic              reached      // run before this cycle already long enough
);

  localparam int SUM_W = CNT_W + SUB_W + 2;

  // ---------------------------------------------------------------------------
  // Run carried from earlier cycles
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] carry;
  logic [TIME_W-1:0] carry_time;
  logic [SUB_W-1:0] carry_sub;

  // ---------------------------------------------------------------------------
  // Run length reached at each sub-block
  // ---------------------------------------------------------------------------
  logic [NSB-1:0] prefix;
  logic [NSB-1:0] reach;

  for (genvar i = 0; i < NSB; i++) begin : g_prefix
    assign prefix[i] = &flags[i:0];
  end

  always_comb begin
    for (int i = 0; i < NSB; i++) begin
      logic window_full;
      window_full = SUM_W'(need) <= SUM_W'(i + 1);
      for (int b = 0; b <= i; b++) begin
        if (SUM_W'(need) > SUM_W'(i - b)) begin
          window_full = window_full && flags[b];
        end
      end
      reach[i] = window_full || (prefix[i] && (SUM_W'(carry) + SUM_W'(i + 1) >= SUM_W'(need)));
    end
  end

  // first sub-block that reaches the count
  logic [SUB_W-1:0] first;

  always_comb begin
    first = '0;
    for (int i = NSB - 1; i >= 0; i--) begin
      if (reach[i]) begin
        first = SUB_W'(i);
      end
    end
  end

  assign hit       = |reach;
  assign hit_carry = prefix[first] && (carry != '0);
  assign hit_time  = hit_carry ? carry_time : cycle_time;
  assign hit_sub   = hit_carry ? carry_sub : SUB_W'(SUM_W'(first) + SUM_W'(1) - SUM_W'(need));
  assign reached   = carry >= need;

  // ---------------------------------------------------------------------------
  // Trailing run of this cycle
  // ---------------------------------------------------------------------------
  logic [SUB_W:0] trailing;

  always_comb begin
    trailing = '0;
    for (int i = 0; i < NSB; i++) begin
      if (flags[i]) begin
        trailing = trailing + 1'b1;
      end else begin
        trailing = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      carry      <= '0;
      carry_time <= '0;
      carry_sub  <= '0;
    end else if (prefix[NSB-1]) begin
      if (carry == '0) begin
        carry_time <= cycle_time;
        carry_sub  <= '0;
      end
      if (SUM_W'(carry) + SUM_W'(NSB) > SUM_W'({CNT_W{1'b1}})) begin
        carry <= '1;
      end else begin
        carry <= CNT_W'(SUM_W'(carry) + SUM_W'(NSB));
      end
    end else begin
      carry      <= CNT_W'(trailing);
      carry_time <= cycle_time;
      carry_sub  <= SUB_W'(NSB - int'(trailing));
    end
  end

endmodule
