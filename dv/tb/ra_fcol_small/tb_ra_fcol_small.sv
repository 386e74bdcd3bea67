// Frame collector testbench at the small build's single carrier.
module tb_ra_fcol_small;

  tb_ra_fcol #(.NUM_CAR(1)) u_bench ();

endmodule
