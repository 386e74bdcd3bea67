// Cubic Lagrange interpolator in integer Horner form, four register stages.
module rdm_tim_farrow
  import rdm_pkg::*;
#(
    localparam int unsigned MU_W = 3
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic signed [SAMP_W-1:0] a,
    input  logic signed [SAMP_W-1:0] b,
    input  logic signed [SAMP_W-1:0] c,
    input  logic signed [SAMP_W-1:0] d,
    input  logic        [  MU_W-1:0] mu,
    output logic signed [ ISI_W-1:0] result
);

  localparam int unsigned POLY_W = 21;
  localparam int unsigned STEP1_W = 25;
  localparam int unsigned STEP2_W = 28;
  localparam int unsigned TOTAL_W = 31;
  localparam int unsigned OUT_SHIFT = 11;

  // COEFFICIENTS
  logic signed [POLY_W-1:0] coef1;
  logic signed [POLY_W-1:0] coef2;
  logic signed [POLY_W-1:0] coef3;
  logic signed [POLY_W-1:0] coef1_q1;
  logic signed [POLY_W-1:0] coef2_q1;
  logic signed [POLY_W-1:0] coef3_q1;
  logic signed [SAMP_W-1:0] b_q1;
  logic        [  MU_W-1:0] mu_q1;

  assign coef1 = -2 * POLY_W'(a) - 3 * POLY_W'(b) + 6 * POLY_W'(c) - POLY_W'(d);
  assign coef2 = 3 * POLY_W'(a) - 6 * POLY_W'(b) + 3 * POLY_W'(c);
  assign coef3 = -POLY_W'(a) + 3 * POLY_W'(b) - 3 * POLY_W'(c) + POLY_W'(d);

  always_ff @(posedge clk) begin
    if (enable) begin
      coef1_q1 <= coef1;
      coef2_q1 <= coef2;
      coef3_q1 <= coef3;
      b_q1     <= b;
      mu_q1    <= mu;
    end
  end

  // HORNER STEP 1
  logic signed [STEP1_W-1:0] step1;
  logic signed [STEP1_W-1:0] step1_q2;
  logic signed [ POLY_W-1:0] coef1_q2;
  logic signed [ SAMP_W-1:0] b_q2;
  logic        [   MU_W-1:0] mu_q2;

  assign step1 = 8 * STEP1_W'(coef2_q1) + $signed({1'b0, mu_q1}) * STEP1_W'(coef3_q1);

  always_ff @(posedge clk) begin
    if (enable) begin
      step1_q2 <= step1;
      coef1_q2 <= coef1_q1;
      b_q2     <= b_q1;
      mu_q2    <= mu_q1;
    end
  end

  // HORNER STEP 2
  logic signed [STEP2_W-1:0] step2;
  logic signed [STEP2_W-1:0] step2_q3;
  logic signed [ SAMP_W-1:0] b_q3;
  logic        [   MU_W-1:0] mu_q3;

  assign step2 = 64 * STEP2_W'(coef1_q2) + $signed({1'b0, mu_q2}) * STEP2_W'(step1_q2);

  always_ff @(posedge clk) begin
    if (enable) begin
      step2_q3 <= step2;
      b_q3     <= b_q2;
      mu_q3    <= mu_q2;
    end
  end

  // HORNER STEP 3 AND ROUNDING
  logic signed [TOTAL_W-1:0] total;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TOTAL_W-1:0] rounded;  // upper bits only repeat the sign
  /* verilator lint_on UNUSEDSIGNAL */

  assign total   = 3072 * TOTAL_W'(b_q3) + $signed({1'b0, mu_q3}) * TOTAL_W'(step2_q3);
  assign rounded = (total + TOTAL_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;  // fits ISI_W, gain 1.5

  always_ff @(posedge clk) begin
    if (enable) begin
      result <= rounded[ISI_W-1:0];
    end
  end

endmodule
