// Canceller's estimator, laid out alone with its gain arrays packed into ports.
module rdm_ra_can_est_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              pass_start,
    input pass_e             pass_kind,
    input logic  [      2:0] seg_shift,
    input logic  [LAG_W-1:0] slope_lag,
    input logic  [ RC_W-1:0] payload_len,

    input logic                          sym_valid,
    input logic        [  SYM_CNT_W-1:0] sym_index,
    input logic signed [       FE_W-1:0] sym_i,
    input logic signed [       FE_W-1:0] sym_q,
    input logic        [PHASE_IDX_W-1:0] sym_phase,

    input  logic update_start,
    input  logic gains_start,
    output logic busy,
    output logic update_done,
    output logic gains_done,

    output logic signed [     DT_W-1:0]             time_step,
    output logic signed [   FREQ_W-1:0]             freq_step,
    output logic        [SEG_COUNT-1:0][GAIN_W-1:0] gain_re,
    output logic        [SEG_COUNT-1:0][GAIN_W-1:0] gain_im,
    output logic        [SEG_IDX_W-1:0]             gain_last,
    output logic        [       RC_W:0]             last_len,
    output logic        [  RECIP_W-1:0]             pair_recip
);

  logic signed [GAIN_W-1:0] gain_re_array[SEG_COUNT];
  logic signed [GAIN_W-1:0] gain_im_array[SEG_COUNT];

  for (genvar j = 0; j < SEG_COUNT; j++) begin : g_gain
    assign gain_re[j] = gain_re_array[j];
    assign gain_im[j] = gain_im_array[j];
  end

  rdm_ra_can_est u_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_start  (pass_start),
      .pass_kind   (pass_kind),
      .seg_shift   (seg_shift),
      .slope_lag   (slope_lag),
      .payload_len (payload_len),
      .sym_valid   (sym_valid),
      .sym_index   (sym_index),
      .sym_i       (sym_i),
      .sym_q       (sym_q),
      .sym_phase   (sym_phase),
      .update_start(update_start),
      .gains_start (gains_start),
      .busy        (busy),
      .update_done (update_done),
      .gains_done  (gains_done),
      .time_step   (time_step),
      .freq_step   (freq_step),
      .gain_re     (gain_re_array),
      .gain_im     (gain_im_array),
      .gain_last   (gain_last),
      .last_len    (last_len),
      .pair_recip  (pair_recip)
  );

endmodule
