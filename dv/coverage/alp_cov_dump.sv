module alp_cov_dump;
  import "DPI-C" function void alp_cov_write();

  final alp_cov_write();
endmodule
