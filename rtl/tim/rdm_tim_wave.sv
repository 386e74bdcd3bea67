// Square-law timing wave and power averages of one sample, over two stages.
module rdm_tim_wave
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
(
    input  logic                     clk,
    input  logic                     enable,
    input  logic        [  SQ_W-1:0] square,
    input  logic        [       1:0] phase,
    input  logic                     present,
    input  logic                     clear,
    input  logic signed [WAVE_W-1:0] w_re,
    input  logic signed [WAVE_W-1:0] w_im,
    input  logic        [ PWR_W-1:0] pwr,
    output logic signed [WAVE_W-1:0] w_re_next,  // one stage after the inputs
    output logic signed [WAVE_W-1:0] w_im_next,
    output logic        [ PWR_W-1:0] pwr_next
);

  localparam int unsigned DIFF_W = WAVE_W + 1;
  localparam int unsigned STEP_W = DIFF_W - TW_K;
  localparam int unsigned LOW_W = 17;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;

  // Carry select, so that the rotation, the restart and the subtraction fit in one stage
  function automatic logic [DIFF_W-1:0] difference(logic [DIFF_W-1:0] minuend,
                                                   logic [DIFF_W-1:0] subtrahend);
    logic [DIFF_W-1:0] inverse;
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_borrow;
    logic [HIGH_W-1:0] high_carry;
    inverse     = ~subtrahend;
    low         = (LOW_W + 1)'(minuend[LOW_W-1:0]) + (LOW_W + 1)'(inverse[LOW_W-1:0]) + 1'b1;
    high_borrow = minuend[DIFF_W-1:LOW_W] + inverse[DIFF_W-1:LOW_W];
    high_carry  = minuend[DIFF_W-1:LOW_W] + inverse[DIFF_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carry : high_borrow, low[LOW_W-1:0]};
  endfunction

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
  // The step toward the input is registered before it is added, so each stage holds one carry
  // chain. An absent sample gets a zero step, which keeps the averages as they were.
  logic                     restart;
  logic signed [DIFF_W-1:0] base_re;
  logic signed [DIFF_W-1:0] base_im;
  logic signed [DIFF_W-1:0] base_pwr;
  logic signed [DIFF_W-1:0] diff_re;
  logic signed [DIFF_W-1:0] diff_im;
  logic signed [DIFF_W-1:0] diff_pwr;

  assign restart  = clear && present;
  assign base_re  = restart ? '0 : DIFF_W'(w_re);
  assign base_im  = restart ? '0 : DIFF_W'(w_im);
  assign base_pwr = restart ? '0 : $signed(DIFF_W'(pwr));
  assign diff_re  = difference(rot_re, base_re);
  assign diff_im  = difference(rot_im, base_im);
  assign diff_pwr = difference(square_ext, base_pwr);

  logic signed [DIFF_W-1:0] base_re_q;
  logic signed [DIFF_W-1:0] base_im_q;
  logic signed [DIFF_W-1:0] base_pwr_q;
  logic signed [STEP_W-1:0] step_re_q;
  logic signed [STEP_W-1:0] step_im_q;
  logic signed [STEP_W-1:0] step_pwr_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      base_re_q  <= base_re;
      base_im_q  <= base_im;
      base_pwr_q <= base_pwr;
      step_re_q  <= present ? STEP_W'(diff_re >>> TW_K) : '0;
      step_im_q  <= present ? STEP_W'(diff_im >>> TW_K) : '0;
      step_pwr_q <= present ? STEP_W'(diff_pwr >>> TW_K) : '0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] sum_re;   // an average stays inside its input range, so the top bit is spare
  logic signed [DIFF_W-1:0] sum_im;
  logic signed [DIFF_W-1:0] sum_pwr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_re  = base_re_q + DIFF_W'(step_re_q);
  assign sum_im  = base_im_q + DIFF_W'(step_im_q);
  assign sum_pwr = base_pwr_q + DIFF_W'(step_pwr_q);

  assign w_re_next = sum_re[WAVE_W-1:0];
  assign w_im_next = sum_im[WAVE_W-1:0];
  assign pwr_next  = sum_pwr[PWR_W-1:0];

endmodule
