// Channelizer testbench at the small build's size.
module tb_chan_small;

  tb_chan #(
      .NUM_CH(8),
      .BUDGET(16)
  ) u_bench ();

endmodule
