// Writes the model's coverage counts when the testbench calls final()
module jrt_coverage_dump;

  import "DPI-C" function void jrt_coverage_write();

  final jrt_coverage_write();

endmodule
