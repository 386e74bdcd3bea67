// Cubic Lagrange interpolator in integer power form, four register stages.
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
  localparam int unsigned MU2_W = 2 * MU_W;
  localparam int unsigned MU3_W = 3 * MU_W;
  localparam int unsigned TERM1_W = POLY_W + MU_W + 1;
  localparam int unsigned TERM2_W = POLY_W + MU2_W + 1;
  localparam int unsigned TERM3_W = POLY_W + MU3_W + 1;
  localparam int unsigned TOTAL_W = 31;
  localparam int unsigned OUT_SHIFT = 11;

  // COEFFICIENTS AND POWERS OF MU
  logic signed [POLY_W-1:0] coef1;
  logic signed [POLY_W-1:0] coef2;
  logic signed [POLY_W-1:0] coef3;
  logic        [ MU2_W-1:0] mu_square;
  logic        [ MU3_W-1:0] mu_cube;
  logic signed [POLY_W-1:0] coef1_q1;
  logic signed [POLY_W-1:0] coef2_q1;
  logic signed [POLY_W-1:0] coef3_q1;
  logic signed [SAMP_W-1:0] b_q1;
  logic        [  MU_W-1:0] mu_q1;
  logic        [ MU2_W-1:0] mu_square_q1;
  logic        [ MU3_W-1:0] mu_cube_q1;

  assign coef1 = -2 * POLY_W'(a) - 3 * POLY_W'(b) + 6 * POLY_W'(c) - POLY_W'(d);
  assign coef2 = 3 * POLY_W'(a) - 6 * POLY_W'(b) + 3 * POLY_W'(c);
  assign coef3 = -POLY_W'(a) + 3 * POLY_W'(b) - 3 * POLY_W'(c) + POLY_W'(d);

  always_comb begin
    case (mu)
      3'd0:    {mu_square, mu_cube} = {6'd0, 9'd0};
      3'd1:    {mu_square, mu_cube} = {6'd1, 9'd1};
      3'd2:    {mu_square, mu_cube} = {6'd4, 9'd8};
      3'd3:    {mu_square, mu_cube} = {6'd9, 9'd27};
      3'd4:    {mu_square, mu_cube} = {6'd16, 9'd64};
      3'd5:    {mu_square, mu_cube} = {6'd25, 9'd125};
      3'd6:    {mu_square, mu_cube} = {6'd36, 9'd216};
      default: {mu_square, mu_cube} = {6'd49, 9'd343};
    endcase
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      coef1_q1     <= coef1;
      coef2_q1     <= coef2;
      coef3_q1     <= coef3;
      b_q1         <= b;
      mu_q1        <= mu;
      mu_square_q1 <= mu_square;
      mu_cube_q1   <= mu_cube;
    end
  end

  // TERMS
  // Horner's nesting is expanded to 3072·b + 64·mu·C1 + 8·mu²·C2 + mu³·C3 so that every product
  // is registered before it is added. Every term is exact, so the total equals the Horner total.
  // The first term carries the rounding constant of the output shift.
  logic signed [TERM1_W-1:0] term1_q2;
  logic signed [TERM2_W-1:0] term2_q2;
  logic signed [TERM3_W-1:0] term3_q2;
  logic signed [TOTAL_W-1:0] term0_q2;

  always_ff @(posedge clk) begin
    if (enable) begin
      term1_q2 <= $signed({1'b0, mu_q1}) * TERM1_W'(coef1_q1);
      term2_q2 <= $signed({1'b0, mu_square_q1}) * TERM2_W'(coef2_q1);
      term3_q2 <= $signed({1'b0, mu_cube_q1}) * TERM3_W'(coef3_q1);
      term0_q2 <= 3072 * TOTAL_W'(b_q1) + TOTAL_W'(1 << (OUT_SHIFT - 1));
    end
  end

  // PARTIAL SUMS
  logic signed [TOTAL_W-1:0] upper_q3;
  logic signed [TOTAL_W-1:0] lower_q3;

  always_ff @(posedge clk) begin
    if (enable) begin
      upper_q3 <= term0_q2 + 64 * TOTAL_W'(term1_q2);
      lower_q3 <= 8 * TOTAL_W'(term2_q2) + TOTAL_W'(term3_q2);
    end
  end

  // TOTAL AND ROUNDING
  logic signed [TOTAL_W-1:0] total;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TOTAL_W-1:0] rounded;  // upper bits only repeat the sign
  /* verilator lint_on UNUSEDSIGNAL */

  assign total   = upper_q3 + lower_q3;
  assign rounded = total >>> OUT_SHIFT;  // fits ISI_W, gain 1.5

  always_ff @(posedge clk) begin
    if (enable) begin
      result <= rounded[ISI_W-1:0];
    end
  end

endmodule
