// Canceller's gain track, laid out alone with its gain arrays packed into ports.
module rdm_ra_can_track_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             start,
    input logic [SYM_CNT_W-1:0]             sync_len,
    input logic [SYM_CNT_W-1:0]             burst_len,
    input logic [          2:0]             seg,
    input logic [SEG_COUNT-1:0][GAIN_W-1:0] gain_re,
    input logic [SEG_COUNT-1:0][GAIN_W-1:0] gain_im,
    input logic [SEG_IDX_W-1:0]             gain_last,
    input logic [       RC_W:0]             last_len,
    input logic [  RECIP_W-1:0]             pair_recip,

    output logic [  SYM_IDX_W-1:0] phase_index,
    input  logic [PHASE_IDX_W-1:0] phase,

    output logic                     out_valid,
    input  logic                     out_ready,
    output logic signed [GAIN_W-1:0] out_re,
    output logic signed [GAIN_W-1:0] out_im
);

  logic signed [GAIN_W-1:0] gain_re_array[SEG_COUNT];
  logic signed [GAIN_W-1:0] gain_im_array[SEG_COUNT];

  for (genvar j = 0; j < SEG_COUNT; j++) begin : g_gain
    assign gain_re_array[j] = gain_re[j];
    assign gain_im_array[j] = gain_im[j];
  end

  rdm_ra_can_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .sync_len   (sync_len),
      .burst_len  (burst_len),
      .seg        (seg),
      .gain_re    (gain_re_array),
      .gain_im    (gain_im_array),
      .gain_last  (gain_last),
      .last_len   (last_len),
      .pair_recip (pair_recip),
      .phase_index(phase_index),
      .phase      (phase),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_re     (out_re),
      .out_im     (out_im)
  );

endmodule
