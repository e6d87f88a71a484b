// Writes the coverage of a unit testbench when its model ends.
module atw_coverage_dump;

  import "DPI-C" function void atw_coverage_write();

  final atw_coverage_write();

endmodule

// The unit testbenches call final() but never write coverage themselves.
bind `ATW_COVERAGE_BIND atw_coverage_dump u_coverage_dump ();
