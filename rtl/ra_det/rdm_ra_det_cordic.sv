// Vectoring CORDIC of the detector's carrier offset, one micro-rotation a cycle.
module rdm_ra_det_cordic #(
    parameter int unsigned XY_W = 32,
    parameter int unsigned Z_W  = 24
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic signed [XY_W-1:0] x_in,
    input  logic signed [XY_W-1:0] y_in,
    input  logic signed [ Z_W-1:0] z_in,
    output logic                   done,
    output logic signed [ Z_W-1:0] z_out
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned STEP_W = $clog2(ITERATIONS);
  localparam int unsigned LOW_W = XY_W / 2;
  localparam int unsigned HIGH_W = XY_W - LOW_W;

  // ANGLE TABLE, round(2^22 * atan(2^-i) / (2*pi))
  function automatic logic signed [Z_W-1:0] atan_step(logic [STEP_W-1:0] index);
    case (index)
      4'd0:    return Z_W'(524288);
      4'd1:    return Z_W'(309505);
      4'd2:    return Z_W'(163534);
      4'd3:    return Z_W'(83012);
      4'd4:    return Z_W'(41667);
      4'd5:    return Z_W'(20854);
      4'd6:    return Z_W'(10430);
      4'd7:    return Z_W'(5215);
      4'd8:    return Z_W'(2608);
      4'd9:    return Z_W'(1304);
      4'd10:   return Z_W'(652);
      4'd11:   return Z_W'(326);
      4'd12:   return Z_W'(163);
      4'd13:   return Z_W'(81);
      4'd14:   return Z_W'(41);
      default: return Z_W'(20);
    endcase
  endfunction

  logic                     running;
  logic                     upper;  // second cycle of a micro-rotation
  logic        [STEP_W-1:0] step;
  logic signed [  XY_W-1:0] x_reg;
  logic signed [  XY_W-1:0] y_reg;
  logic signed [   Z_W-1:0] z_reg;
  logic signed [  XY_W-1:0] x_shifted;
  logic signed [  XY_W-1:0] y_shifted;
  logic        [  XY_W-1:0] x_addend;
  logic        [  XY_W-1:0] y_addend;
  logic                     y_negative;

  // MICRO-ROTATION
  // A negative Y turns the vector counterclockwise: X - (Y >> i), Y + (X >> i), Z - A_i. Each
  // micro-rotation takes two cycles, the shift and the lower halves of the sums in the first and
  // the upper halves in the second, because the shifter and a 32-bit carry chain do not fit one.
  assign x_shifted  = x_reg >>> step;
  assign y_shifted  = y_reg >>> step;
  assign y_negative = y_reg[XY_W-1];
  assign x_addend   = y_negative ? ~y_shifted : y_shifted;
  assign y_addend   = y_negative ? x_shifted : ~x_shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      upper   <= 1'b0;
      done    <= 1'b0;
      step    <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        upper   <= 1'b0;
        step    <= '0;
      end else if (running) begin
        upper <= !upper;
        if (upper) begin
          step <= step + 1'b1;
          if (step == STEP_W'(ITERATIONS - 1)) begin
            running <= 1'b0;
            done    <= 1'b1;
          end
        end
      end
    end
  end

  // LOWER AND UPPER HALVES
  logic [LOW_W:0] x_low;  // with its carry out
  logic [LOW_W:0] y_low;
  logic [HIGH_W-1:0] x_high_addend;
  logic [HIGH_W-1:0] y_high_addend;

  always_ff @(posedge clk) begin
    if (start) begin
      x_reg <= x_in;
      y_reg <= y_in;
      z_reg <= z_in;
    end else if (running && !upper) begin
      x_low <= {1'b0, x_reg[LOW_W-1:0]} + {1'b0, x_addend[LOW_W-1:0]} + (LOW_W + 1)'(y_negative);
      y_low <= {1'b0, y_reg[LOW_W-1:0]} + {1'b0, y_addend[LOW_W-1:0]} + (LOW_W + 1)'(!y_negative);
      x_high_addend <= x_addend[XY_W-1:LOW_W];
      y_high_addend <= y_addend[XY_W-1:LOW_W];
      z_reg <= y_negative ? z_reg - atan_step(step) : z_reg + atan_step(step);
    end else if (running) begin
      x_reg <= {x_reg[XY_W-1:LOW_W] + x_high_addend + HIGH_W'(x_low[LOW_W]), x_low[LOW_W-1:0]};
      y_reg <= {y_reg[XY_W-1:LOW_W] + y_high_addend + HIGH_W'(y_low[LOW_W]), y_low[LOW_W-1:0]};
    end
  end

  assign z_out = z_reg;

endmodule
