// Cover points of the frame collector: every drop status.
module rdm_ra_fcol_cov
  import rdm_ra_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          drop_valid,
    input frame_status_e drop_status,
    input logic          store_sat
);

  // DROP STATUS
  c_drop_cut :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_status == FST_CUT);
  c_drop_short :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_status == FST_SHORT);
  c_drop_retune :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_status == FST_RETUNE);
  c_drop_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_status == FST_DROPPED);

  // STORAGE
  c_store_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) store_sat);

endmodule

bind rdm_ra_fcol rdm_ra_fcol_cov u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .drop_valid (evt.drop_valid),
    .drop_status(evt.drop_status),
    .store_sat  (evt.store_sat_valid)
);
