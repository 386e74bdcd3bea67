// Iterative CORDIC, one micro-rotation a cycle, in vectoring or rotation mode.
module rdm_ddet_cordic #(
    parameter int unsigned XY_W = 22,
    parameter int unsigned Z_W  = 24
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   vectoring,  // drive Y to zero, else drive Z to zero
    input  logic signed [XY_W-1:0] x_in,
    input  logic signed [XY_W-1:0] y_in,
    input  logic signed [ Z_W-1:0] z_in,
    output logic                   done,
    output logic signed [XY_W-1:0] x_out,
    output logic signed [XY_W-1:0] y_out,
    output logic signed [ Z_W-1:0] z_out
);

  localparam int unsigned ITERATIONS = 16;

  // ANGLE TABLE, round(2^22 * atan(2^-i) / (2*pi))
  function automatic logic signed [Z_W-1:0] atan_step(logic [3:0] index);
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

  logic                   running;
  logic                   mode_vectoring;
  logic        [     3:0] step;
  logic signed [XY_W-1:0] x_reg;
  logic signed [XY_W-1:0] y_reg;
  logic signed [ Z_W-1:0] z_reg;
  logic signed [XY_W-1:0] x_shifted;
  logic signed [XY_W-1:0] y_shifted;
  logic                   counter_clockwise;

  // MICRO-ROTATION
  assign x_shifted         = x_reg >>> step;
  assign y_shifted         = y_reg >>> step;
  assign counter_clockwise = mode_vectoring ? y_reg[XY_W-1] : !z_reg[Z_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
      step    <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        step    <= '0;
      end else if (running) begin
        step <= step + 4'd1;
        if (step == 4'(ITERATIONS - 1)) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      mode_vectoring <= vectoring;
      x_reg          <= x_in;
      y_reg          <= y_in;
      z_reg          <= z_in;
    end else if (running) begin
      if (counter_clockwise) begin
        x_reg <= x_reg - y_shifted;
        y_reg <= y_reg + x_shifted;
        z_reg <= z_reg - atan_step(step);
      end else begin
        x_reg <= x_reg + y_shifted;
        y_reg <= y_reg - x_shifted;
        z_reg <= z_reg + atan_step(step);
      end
    end
  end

  assign x_out = x_reg;
  assign y_out = y_reg;
  assign z_out = z_reg;

endmodule
