// Square-law timing wave and power averages of one sample.
module rdm_tim_wave
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
(
    input  logic        [  SQ_W-1:0] square,
    input  logic        [       1:0] phase,
    input  logic                     present,
    input  logic                     clear,
    input  logic signed [WAVE_W-1:0] w_re,
    input  logic signed [WAVE_W-1:0] w_im,
    input  logic        [ PWR_W-1:0] pwr,
    output logic signed [WAVE_W-1:0] w_re_next,
    output logic signed [WAVE_W-1:0] w_im_next,
    output logic        [ PWR_W-1:0] pwr_next
);

  localparam int unsigned DIFF_W = WAVE_W + 1;

  // ROTATION BY -PI N / 2
  logic signed [DIFF_W-1:0] rot_re;
  logic signed [DIFF_W-1:0] rot_im;
  logic signed [DIFF_W-1:0] square_ext;

  assign square_ext = $signed(DIFF_W'(square));

  always_comb begin
    unique case (phase)
      2'd0: begin
        rot_re = square_ext;
        rot_im = '0;
      end
      2'd1: begin
        rot_re = '0;
        rot_im = -square_ext;
      end
      2'd2: begin
        rot_re = -square_ext;
        rot_im = '0;
      end
      default: begin
        rot_re = '0;
        rot_im = square_ext;
      end
    endcase
  end

  // LEAKY AVERAGES
  logic signed [DIFF_W-1:0] base_re;
  logic signed [DIFF_W-1:0] base_im;
  logic signed [DIFF_W-1:0] base_pwr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] sum_re;   // an average stays inside its input range, so the top bit is spare
  logic signed [DIFF_W-1:0] sum_im;
  logic signed [DIFF_W-1:0] sum_pwr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign base_re = clear ? '0 : DIFF_W'(w_re);
  assign base_im = clear ? '0 : DIFF_W'(w_im);
  assign base_pwr = clear ? '0 : $signed(DIFF_W'(pwr));

  assign sum_re = base_re + ((rot_re - base_re) >>> TW_K);
  assign sum_im = base_im + ((rot_im - base_im) >>> TW_K);
  assign sum_pwr = base_pwr + ((square_ext - base_pwr) >>> TW_K);

  assign w_re_next = present ? sum_re[WAVE_W-1:0] : w_re;
  assign w_im_next = present ? sum_im[WAVE_W-1:0] : w_im;
  assign pwr_next = present ? sum_pwr[PWR_W-1:0] : pwr;

endmodule
