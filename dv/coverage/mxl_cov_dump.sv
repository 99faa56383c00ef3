// Writes the coverage counters of a coverage build when its model ends.
module mxl_cov_dump;
  import "DPI-C" context function void mxl_cov_write();

  final mxl_cov_write();
endmodule
