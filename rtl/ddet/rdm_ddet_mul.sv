// Shared multiplier of the detector, four products of one complex pass.
module rdm_ddet_mul #(
    parameter int unsigned MUL_W = 21
) (
    input logic                clk,
    input logic                rst_n,
          rdm_ddet_mul_if.unit pass
);

  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned MUL_SPLIT = 11;
  localparam int unsigned LAST_STEP = 6;
  localparam int unsigned FIRST_TAKE = 3;  // multiplier latency in steps

  logic        [                 2:0] step;
  logic signed [           MUL_W-1:0] mul_a;
  logic signed [           MUL_W-1:0] mul_b;
  logic signed [           MUL_W-1:0] mul_a_q;
  logic signed [           MUL_W-1:0] mul_b_q;
  logic signed [  PROD_W-MUL_SPLIT:0] mul_lo;
  logic signed [PROD_W-MUL_SPLIT-1:0] mul_hi;
  logic signed [          PROD_W-1:0] mul_out;
  logic signed [          PROD_W-1:0] prod    [3];

  // STEP COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (!pass.issue || step == 3'(LAST_STEP)) begin
      step <= '0;
    end else begin
      step <= step + 3'd1;
    end
  end

  // OPERANDS
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (pass.issue) begin
      case (step)
        3'd0: begin
          mul_a = pass.a_re;
          mul_b = pass.b_re;
        end
        3'd1: begin
          mul_a = pass.a_im;
          mul_b = pass.b_im;
        end
        3'd2: begin
          mul_a = pass.a_im;
          mul_b = pass.b_re;
        end
        default: begin
          mul_a = pass.a_re;
          mul_b = pass.b_im;
        end
      endcase
    end
  end

  // Operands and product are both registered, so the multiplier has a whole cycle.
  // The product is built from two registered halves of the second operand.
  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
    mul_lo  <= mul_a_q * $signed({1'b0, mul_b_q[MUL_SPLIT-1:0]});
    mul_hi  <= mul_a_q * $signed(mul_b_q[MUL_W-1:MUL_SPLIT]);
    mul_out <= (PROD_W'(mul_hi) <<< MUL_SPLIT) + PROD_W'(mul_lo);
  end

  // The product issued at step k is taken at step k + 3, the last one straight from the register.
  always_ff @(posedge clk) begin
    if (pass.issue && step >= 3'(FIRST_TAKE) && step < 3'(LAST_STEP)) begin
      prod[2'(step-3'(FIRST_TAKE))] <= mul_out;
    end
  end

  assign pass.done      = pass.issue && (step == 3'(LAST_STEP));
  assign pass.result[0] = prod[0];
  assign pass.result[1] = prod[1];
  assign pass.result[2] = prod[2];
  assign pass.result[3] = mul_out;

endmodule
