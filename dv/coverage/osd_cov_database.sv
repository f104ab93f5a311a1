// =============================================================================
// osd_cov_database.sv : coverage database named after the test
// =============================================================================

module osd_cov_database;

  import "DPI-C" function void osd_cov_name(input string test);

  string test;

  initial begin
    if ($value$plusargs("test=%s", test)) begin
      osd_cov_name(test);
    end
  end

endmodule

bind osd_top osd_cov_database u_cov_database ();
