module coverage_dump;

  import "DPI-C" context function void coverage_dump_write();

  final coverage_dump_write();

endmodule
