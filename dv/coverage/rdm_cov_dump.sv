// Writes the coverage counts of a top-level run when the model finishes.
module rdm_cov_dump;

  import "DPI-C" function void rdm_cov_dump_write();

  final rdm_cov_dump_write();

endmodule

bind rdm_top rdm_cov_dump u_cov_dump ();
