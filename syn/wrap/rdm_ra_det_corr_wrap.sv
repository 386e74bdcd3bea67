// Detector's sync word correlator, laid out alone.
module rdm_ra_det_corr_wrap
  import rdm_ra_det_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic        [       7:0] threshold,
    input  logic        [ IDX_W-1:0] positions,
    input  logic                     issue,
    input  logic        [       1:0] issue_q,
    input  logic                     issue_first,
    input  logic                     issue_last,
    input  logic        [ IDX_W-3:0] issue_group,
    input  logic        [WORD_W-1:0] rd_data,
    output logic                     pos_valid,
    output logic        [ IDX_W-1:0] pos_index,
    output logic signed [   C_W-1:0] pos_c_re,
    output logic signed [   C_W-1:0] pos_c_im,
    output logic        [   T_W-1:0] pos_total,
    output logic        [   F_W-1:0] pos_mag,
    output logic                     pos_eligible
);

  rdm_ra_det_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .threshold   (threshold),
      .positions   (positions),
      .issue       (issue),
      .issue_q     (issue_q),
      .issue_first (issue_first),
      .issue_last  (issue_last),
      .issue_group (issue_group),
      .rd_data     (rd_data),
      .pos_valid   (pos_valid),
      .pos_index   (pos_index),
      .pos_c_re    (pos_c_re),
      .pos_c_im    (pos_c_im),
      .pos_total   (pos_total),
      .pos_mag     (pos_mag),
      .pos_eligible(pos_eligible)
  );

endmodule
