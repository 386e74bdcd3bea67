// Detector's candidate picker, laid out alone.
module rdm_ra_det_pick_wrap
  import rdm_ra_det_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic        [IDX_W-1:0] positions,
    input  logic                    pos_valid,
    input  logic        [IDX_W-1:0] pos_index,
    input  logic signed [  C_W-1:0] pos_c_re,
    input  logic signed [  C_W-1:0] pos_c_im,
    input  logic        [  T_W-1:0] pos_total,
    input  logic        [  F_W-1:0] pos_mag,
    input  logic                    pos_eligible,
    output logic                    done,
    output logic        [      1:0] count,
    output rec_t                    first,
    output rec_t                    second
);

  rdm_ra_det_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .positions   (positions),
      .pos_valid   (pos_valid),
      .pos_index   (pos_index),
      .pos_c_re    (pos_c_re),
      .pos_c_im    (pos_c_im),
      .pos_total   (pos_total),
      .pos_mag     (pos_mag),
      .pos_eligible(pos_eligible),
      .done        (done),
      .count       (count),
      .first       (first),
      .second      (second)
  );

endmodule
