// Timing phase detector and vote gate, three register stages from the phase.
module rdm_tim_ped
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
(
    input  logic                     clk,
    input  logic                     enable,
    input  logic signed [WAVE_W-1:0] w_re,
    input  logic signed [WAVE_W-1:0] w_im,
    input  logic        [ PWR_W-1:0] pwr,
    input  logic        [ TAU_W-1:0] tau,       // one stage ahead of W and P
    output logic                     vote_up,
    output logic                     vote_down
);

  localparam int unsigned PROD_W = WAVE_W + TRIG_W;
  localparam int unsigned ERROR_W = PROD_W + 1;
  localparam int unsigned MAG_W = WAVE_W + 1;
  localparam int unsigned QUARTER = 8;

  // Quarter wave of round(4096 cos(2 pi r / 32)), r = 0 to 8
  function automatic logic signed [TRIG_W-1:0] quarter_cos(logic [3:0] step);
    case (step)
      4'd0:    return 14'sd4096;
      4'd1:    return 14'sd4017;
      4'd2:    return 14'sd3784;
      4'd3:    return 14'sd3406;
      4'd4:    return 14'sd2896;
      4'd5:    return 14'sd2276;
      4'd6:    return 14'sd1567;
      4'd7:    return 14'sd799;
      default: return 14'sd0;
    endcase
  endfunction

  function automatic logic signed [TRIG_W-1:0] cos_table(logic [TAU_W-1:0] index);
    logic [3:0] step;
    logic [3:0] mirror;
    step   = {1'b0, index[2:0]};
    mirror = 4'(QUARTER) - step;
    unique case (index[4:3])
      2'd0:    return quarter_cos(step);
      2'd1:    return -quarter_cos(mirror);
      2'd2:    return -quarter_cos(step);
      default: return quarter_cos(mirror);
    endcase
  endfunction

  // TABLE LOOKUP
  // The table is read a stage early, so the multipliers start from registers.
  logic signed [TRIG_W-1:0] cos_tau;
  logic signed [TRIG_W-1:0] sin_tau;

  always_ff @(posedge clk) begin
    if (enable) begin
      cos_tau <= cos_table(tau);
      sin_tau <= cos_table(tau - TAU_W'(QUARTER));
    end
  end

  // PRODUCTS AND GATE
  logic signed [PROD_W-1:0] prod_im;
  logic signed [PROD_W-1:0] prod_re;
  logic        [ MAG_W-1:0] mag_re;
  logic        [ MAG_W-1:0] mag_im;
  logic        [ MAG_W-1:0] magnitude;
  logic                     quiet;  // wave too small to vote
  logic signed [PROD_W-1:0] prod_im_q;
  logic signed [PROD_W-1:0] prod_re_q;
  logic                     quiet_q;

  assign prod_im   = PROD_W'(w_im) * PROD_W'(cos_tau);
  assign prod_re   = PROD_W'(w_re) * PROD_W'(sin_tau);

  assign mag_re    = w_re[WAVE_W-1] ? MAG_W'(-MAG_W'(w_re)) : MAG_W'(w_re);
  assign mag_im    = w_im[WAVE_W-1] ? MAG_W'(-MAG_W'(w_im)) : MAG_W'(w_im);
  assign magnitude = mag_re + mag_im;
  assign quiet     = magnitude < MAG_W'(pwr >> VOTE_SHIFT);

  always_ff @(posedge clk) begin
    if (enable) begin
      prod_im_q <= prod_im;
      prod_re_q <= prod_re;
      quiet_q   <= quiet;
    end
  end

  // VOTE
  logic signed [ERROR_W-1:0] phase_error;

  assign phase_error = ERROR_W'(prod_im_q) + ERROR_W'(prod_re_q);

  always_ff @(posedge clk) begin
    if (enable) begin
      vote_up   <= !quiet_q && phase_error < 0;
      vote_down <= !quiet_q && phase_error > 0;
    end
  end

endmodule
