// =============================================================================
// bdz_cov_dump.sv : writes coverage counts when the model ends
// =============================================================================

module bdz_cov_dump;

  import "DPI-C" context function void bdz_cov_write();

  // The C++ benches never write coverage themselves, so every model that is
  // bound to this module saves its counts from its own final block.
  /*verilator coverage_off*/
  final bdz_cov_write();
  /*verilator coverage_on*/

endmodule
