// Cover points across the units of the random-access demodulator: a flush against the canceller.
module rdm_ra_top_cov #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_CAR-1:0] flush,      // sequencer flush pulse
    input logic [NUM_CAR-1:0] sic_car,    // carrier of the frame on the SIC port
    input logic               can_write,  // canceller read-modify-write
    input logic [NUM_CAR-1:0] retune
);

  logic flush_sic;

  assign flush_sic = |(flush & sic_car);

  // FLUSH OF THE FRAME IN SIC
  c_flush_during_subtraction :
  cover property (@(posedge clk) disable iff (!rst_n) flush_sic && can_write);

  // RETUNE
  c_retune :
  cover property (@(posedge clk) disable iff (!rst_n) |retune);

endmodule

bind rdm_ra_top rdm_ra_top_cov #(
    .NUM_CAR(NUM_CAR)
) u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (seq_ctl.flush),
    .sic_car  (NUM_CAR'(1) << fs_sel.car),
    .can_write(fs_can.wr_en),
    .retune   (cfg.retune)
);

bind rdm_ra_top rdm_cov_dump u_cov_dump ();
