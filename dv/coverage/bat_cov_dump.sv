// =============================================================================
// bat_cov_dump.sv: coverage data writer for the test top
// =============================================================================

module bat_cov_dump;

  import "DPI-C" context function void bat_cov_write();

  final bat_cov_write();

endmodule

bind `BAT_COV_TOP bat_cov_dump u_bat_cov_dump ();
