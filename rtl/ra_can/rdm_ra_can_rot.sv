// Pipelined CORDIC rotator, a quadrant stage and one micro-rotation a stage.
module rdm_ra_can_rot
  import rdm_ra_can_pkg::*;
(
    input  logic                     clk,
    input  logic signed [ ROT_W-1:0] x_in,
    input  logic signed [ ROT_W-1:0] y_in,
    input  logic        [TURN_W-1:0] phase,  // 2^-22 turn, counter-clockwise
    output logic signed [ ROT_W-1:0] x_out,
    output logic signed [ ROT_W-1:0] y_out
);

  logic signed [  ROT_W-1:0] x_stage  [CORDIC_STEPS+1];
  logic signed [  ROT_W-1:0] y_stage  [CORDIC_STEPS+1];
  logic signed [ANGLE_W-1:0] z_stage  [CORDIC_STEPS+1];
  logic        [ TURN_W-1:0] centred;
  logic signed [  ROT_W-1:0] x_scaled;
  logic signed [  ROT_W-1:0] y_scaled;

  // QUADRANT
  // The residual angle is kept within an eighth of a turn either way, inside the CORDIC's range.
  assign centred  = phase + TURN_W'(1 << 19);
  assign x_scaled = x_in <<< 2;
  assign y_scaled = y_in <<< 2;

  always_ff @(posedge clk) begin
    case (centred[TURN_W-1:TURN_W-2])
      2'd0: begin
        x_stage[0] <= x_scaled;
        y_stage[0] <= y_scaled;
      end
      2'd1: begin
        x_stage[0] <= -y_scaled;
        y_stage[0] <= x_scaled;
      end
      2'd2: begin
        x_stage[0] <= -x_scaled;
        y_stage[0] <= -y_scaled;
      end
      default: begin
        x_stage[0] <= y_scaled;
        y_stage[0] <= -x_scaled;
      end
    endcase
    z_stage[0] <= ANGLE_W'($signed({~centred[19], centred[18:0]}));
  end

  // MICRO-ROTATIONS
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    always_ff @(posedge clk) begin
      if (!z_stage[i][ANGLE_W-1]) begin
        x_stage[i+1] <= x_stage[i] - (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] + (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] - atan_step(4'(i));
      end else begin
        x_stage[i+1] <= x_stage[i] + (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] - (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] + atan_step(4'(i));
      end
    end
  end

  assign x_out = x_stage[CORDIC_STEPS];
  assign y_out = y_stage[CORDIC_STEPS];

endmodule
