// =============================================================================
// osd_burst_seq_snap_sva.sv : snapshot store controls, bound to osd_burst_seq_ctx
// =============================================================================

module osd_burst_seq_snap_sva
  import osd_pkg::*;
#(
    parameter int SNAP_NGROUP = 2
) (
    input logic                             clk,
    input logic                             rst,
    input logic [NCTX-1:0]                  rec_valid,
    input logic [NCTX-1:0][            7:0] rec_age,
    // registered controls, bound by name
    input logic [NCTX-1:0][SNAP_NGROUP-1:0] snap_en,
    input logic [NCTX-1:0][SNAP_NGROUP-1:0] snap_we,
    input logic [NCTX-1:0][SNAP_NGROUP-1:0] snap_addr
);

  // A record writes its first two live cycles from age T_SNAP_FIRST and
  // reads them back in order from two cycles before T_SNAP_INTERP.
  localparam int READ_AGE = T_SNAP_INTERP - 2;

  for (genvar k = 0; k < NCTX; k++) begin : g_record
    logic write;
    logic read;

    assign write = rec_valid[k] && rec_age[k] inside {[T_SNAP_FIRST : T_SNAP_FIRST + SNAP_CYCLES - 1]};
    assign read = rec_valid[k] && rec_age[k] inside {READ_AGE, READ_AGE + 1};

    for (genvar g = 0; g < SNAP_NGROUP; g++) begin : g_group
      a_snap_enable :
      assert property (@(posedge clk) disable iff (rst) snap_en[k][g] == (write || read));
      a_snap_write :
      assert property (@(posedge clk) disable iff (rst) snap_en[k][g] |-> snap_we[k][g] == write);
      a_snap_addr :
      assert property (@(posedge clk) disable iff (rst)
        snap_en[k][g] |-> snap_addr[k][g] == (write ? rec_age[k] == 8'(T_SNAP_FIRST + 1)
                                                    : rec_age[k] == 8'(READ_AGE + 1)));
    end
  end

endmodule
