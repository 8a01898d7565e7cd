// ============================================================================
// pen_cov_dump.sv : writes coverage data when simulation ends
// ============================================================================

// Bound into a testbench top by the coverage build. The harness calls final()
// before the model is deleted, so the counters are still valid here.
module pen_cov_dump;

  import "DPI-C" function void pen_cov_dump_write();

  final pen_cov_dump_write();

endmodule
