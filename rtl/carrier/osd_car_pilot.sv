// =============================================================================
// osd_car_pilot.sv : pilot check, slip and order correction, lock
// =============================================================================

module osd_car_pilot
  import osd_pkg::*;
  import osd_car_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  first,
    input  logic                  pilot,
    input  logic [1:0][SYM_W-1:0] pilot_re,
    input  logic [1:0][SYM_W-1:0] pilot_im,
    input  logic                  pilot_stale,
    input  logic                  enable,
    input  logic                  quad_done,
    input  logic [1:0][      1:0] quad_init,
    input  logic                  lock_allowed,
    input  logic [2:0]            slip_pilots,
    output logic [1:0][      1:0] quadrant,
    output logic                  slip,
    output logic                  flip,
    output logic                  locked
);

  localparam logic [1:0][14:0] SEEDS = {15'h33F4, 15'h5E21};

  logic [2:0]       needed;
  logic [3:0]       needed_flip;
  logic [1:0][ 1:0] seen;
  logic [1:0][ 1:0] swapped;
  logic [1:0][ 1:0] swapped_value;
  logic [2:0]       swapped_count;
  logic             swapped_hit;
  logic             swapped_same;
  logic             flip_now;
  logic [1:0][14:0] state;
  logic [1:0][ 1:0] expected;
  logic [1:0][ 1:0] error;
  logic [1:0][ 1:0] run_value;
  logic [1:0][ 2:0] run_count;
  logic [1:0]       correct;
  logic [2:0]       agree;
  logic             pending;

  assign needed      = (slip_pilots == 0) ? 3'd1 : slip_pilots;
  assign needed_flip = 4'(needed) + 4'd1;

  // ---------------------------------------------------------------------------
  // Known pilot m, the next two sequence bits
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [1:0] bits;
      bits[0]     = state[p][14] ^ state[p][13];
      bits[1]     = state[p][13] ^ state[p][12];
      expected[p] = qpsk_quadrant(bits);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEEDS;
    end else if (first) begin
      state <= SEEDS;
    end else if (pilot) begin
      for (int p = 0; p < 2; p++) begin
        state[p] <= {state[p][12:0], state[p][14] ^ state[p][13], state[p][13] ^ state[p][12]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slip runs per polarization
  // ---------------------------------------------------------------------------
  // The pilot is judged before the quadrant correction, against the current
  // correction, so a correction still in flight is never counted twice. A
  // pilot pair taken before an order change is exchanged back first.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      int q;
      q = pilot_stale ? 1 - p : p;
      seen[p] = qpsk_quadrant({pilot_im[q][SYM_W-1], pilot_re[q][SYM_W-1]});
      error[p] = seen[p] - quadrant[p] - expected[p];
      swapped[p] = seen[p] - expected[1-p];
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      correct[p] = pilot && enable && !flip_now && (error[p] != 0)
          && (((error[p] == run_value[p]) ? run_count[p] : 3'd0) + 3'd1 >= needed);
    end
  end

  // ---------------------------------------------------------------------------
  // Polarization order
  // ---------------------------------------------------------------------------
  // The outputs are exchanged when pilots keep missing their own sequence
  // while each output matches the other sequence at a steady quadrant. A
  // pilot that fits both orders neither counts nor breaks the run, because
  // the two pilot sequences often differ by a steady quadrant for a few
  // pilots.

  assign swapped_hit = pilot && enable && (error != 0);
  assign swapped_same = (swapped == swapped_value) && (swapped_count != 0);
  assign flip_now   = swapped_hit && !quad_done
      && (4'(swapped_same ? swapped_count : 3'd0) + 4'd1 >= needed_flip);
  assign flip = flip_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      quadrant      <= '0;
      run_value     <= '0;
      run_count     <= '0;
      slip          <= 1'b0;
      pending       <= 1'b0;
      agree         <= '0;
      locked        <= 1'b0;
      swapped_value <= '0;
      swapped_count <= '0;
    end else if (first) begin
      run_value     <= '0;
      run_count     <= '0;
      slip          <= 1'b0;
      pending       <= 1'b0;
      agree         <= '0;
      locked        <= 1'b0;
      swapped_count <= '0;
    end else begin
      if (quad_done) begin
        quadrant      <= quad_init;
        run_count     <= '0;
        swapped_count <= '0;
        locked        <= lock_allowed;
      end else if (flip_now) begin
        quadrant[0] <= swapped[1];
        quadrant[1] <= swapped[0];
        run_count <= '0;
        swapped_count <= '0;
      end else if (pilot && enable) begin
        if (swapped_hit) begin
          swapped_value <= swapped;
          swapped_count <= swapped_same ? swapped_count + 3'd1 : 3'd1;
        end else if (!swapped_same) begin
          swapped_count <= '0;
        end
        for (int p = 0; p < 2; p++) begin
          if (error[p] == 0) begin
            run_count[p] <= '0;
          end else if (correct[p]) begin
            quadrant[p]  <= quadrant[p] + error[p];
            run_count[p] <= '0;
          end else if (error[p] == run_value[p]) begin
            run_count[p] <= run_count[p] + 3'd1;
          end else begin
            run_value[p] <= error[p];
            run_count[p] <= 3'd1;
          end
        end
      end

      // one pulse per corrected slip, a second one a cycle later
      slip    <= (|correct) || pending;
      pending <= &correct;

      // lock drops at a correction and returns after clean pilots
      if (pilot && enable && !quad_done) begin
        if ((|correct) || flip_now) begin
          locked <= 1'b0;
          agree  <= '0;
        end else if (error == '0) begin
          agree <= (agree == 3'd7) ? agree : agree + 3'd1;
          if (!locked && lock_allowed && (agree + 3'd1 >= needed)) begin
            locked <= 1'b1;
          end
        end else begin
          agree <= '0;
        end
      end
    end
  end

endmodule
