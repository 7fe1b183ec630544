// Coverage dump at the end of simulation

module zf_coverage_dump;

  import "DPI-C" function void zf_coverage_write();

  // Write the counts while the model still exists
  final zf_coverage_write();

endmodule

bind zf_slice zf_coverage_dump u_coverage_dump ();
